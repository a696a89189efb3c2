// Shared widths, records and constants of the Himalaya-SD detector.
package hsd_pkg;

  // SIZES
  localparam int unsigned NUM_ENGINES = 16;
  localparam int unsigned NUM_CTX = 4;
  localparam int unsigned MAX_LAYERS = 4;
  localparam int unsigned MAX_BITS = 32;
  localparam int unsigned NUM_ANT = 4;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned RSTORE_ENTRIES = 16;
  localparam int unsigned ROB_SLOTS = 512;
  localparam int unsigned PENDING_MAX = 32;

  // WIDTHS
  localparam int unsigned IN_W = 16;  // input sample part
  localparam int unsigned HN_W = 18;  // normalized channel part
  localparam int unsigned G_W = 37;  // Gram part
  localparam int unsigned R_W = 20;  // R part
  localparam int unsigned W_W = 20;  // W part, 17 fraction bits
  localparam int unsigned W_FRAC = 17;
  localparam int unsigned YH_W = 26;  // rotated vector part
  localparam int unsigned E_W = 30;  // center numerator part
  localparam int unsigned D_W = 32;  // distance
  localparam int unsigned AMP_W = 5;  // signed lattice amplitude
  localparam int unsigned NODE_W = 18;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned SLOT_W = 9;
  localparam int unsigned AGE_W = SLOT_W + 1;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned GRP_W = 4;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned BUDGET_W = 10;
  localparam int unsigned POOL_W = 12;
  localparam int unsigned INVN_W = 18;
  localparam int unsigned LSH_W = 8;  // signed
  localparam int unsigned LLR_W = 8;
  localparam int unsigned TOPUP_W = 6;  // top-up node count, 0 to 32
  localparam int unsigned COST_W = 24;  // a priori cost of one bit, metric units
  localparam int unsigned LD_W = 12;  // a posteriori LLR before the clip
  localparam int unsigned STAT_W = 128;

  // CONSTANTS
  localparam logic [D_W-1:0] DMAX = '1;
  localparam logic [NODE_W-1:0] NODE_LIMIT = '1;
  localparam int unsigned ZERO_DIAG_MIN = 1 << 20;  // smallest D_k kept
  localparam int unsigned FINISH_MARGIN = 120;  // K of the finish-by time
  localparam int unsigned PACE_BYTES = 256;
  localparam int unsigned APR_WINDOW = 64;  // a priori staging, REs
  localparam int unsigned LA_RECORDS = 8;  // look-ahead group records
  localparam int unsigned LA_REC_W = $clog2(LA_RECORDS);
  localparam int unsigned LA_PATH_DEPTH = 64;  // look-ahead paths waiting for rotation
  localparam int unsigned RUN_SEQ_W = 20;  // sequence numbers across the whole queue
  localparam logic [COST_W-1:0] COST_MAX = '1;
  localparam int unsigned LD_MAX = 2047;
  localparam int unsigned FLUSH_WAIT = 16;
  localparam int unsigned TOPUP_MAX = 32;  // nodes per top-up
  localparam int unsigned TOPUP_AHEAD = 8;  // grant left when a top-up is asked for
  localparam logic [31:0] ID_VALUE = 32'h4853_4401;

  // RADIUS MODES
  localparam logic [2:0] RADIUS_NONE = 3'd0;
  localparam logic [2:0] RADIUS_FIXED = 3'd1;
  localparam int unsigned MAX_SPHERES = 2 * MAX_LAYERS;

  // ORDER MODES
  localparam logic [1:0] ORDER_NATURAL = 2'd0;
  localparam logic [1:0] ORDER_SORTED = 2'd1;
  localparam logic [1:0] ORDER_MIN_RESIDUAL = 2'd2;

  // BEAT KINDS
  localparam logic [2:0] KIND_RX = 3'd4;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_ERR = 12'h00C;
  localparam logic [11:0] REG_ERR_EN = 12'h010;
  localparam logic [11:0] REG_POOL_MAX = 12'h014;
  localparam logic [11:0] REG_POOL = 12'h018;
  localparam logic [11:0] REG_TAIL_COUNT = 12'h01C;
  localparam logic [11:0] REG_NODES_LO = 12'h020;
  localparam logic [11:0] REG_NODES_HI = 12'h024;
  localparam logic [11:0] REG_RE_COUNT = 12'h028;
  localparam logic [11:0] REG_EXH_COUNT = 12'h02C;
  localparam logic [11:0] REG_CAP_COUNT = 12'h030;
  localparam logic [11:0] REG_CUT_COUNT = 12'h034;
  localparam logic [11:0] REG_ALLOC_COUNT = 12'h038;
  localparam logic [11:0] REG_ERR_COUNT = 12'h03C;
  localparam logic [11:0] REG_DESC0 = 12'h040;
  localparam logic [11:0] REG_DESC1 = 12'h044;
  localparam logic [11:0] REG_DESC2 = 12'h048;
  localparam logic [11:0] REG_DESC3 = 12'h04C;
  localparam logic [11:0] REG_PUSH = 12'h050;
  localparam logic [11:0] REG_ZAPR_COUNT = 12'h054;

  // ERROR BITS
  localparam int unsigned ERR_BADDESC = 0;
  localparam int unsigned ERR_QFULL = 1;
  localparam int unsigned ERR_MISORDER = 2;
  localparam int unsigned ERR_SHORT = 3;
  localparam int unsigned ERR_NOTLAST = 4;
  localparam int unsigned ERR_NLIM = 5;
  localparam int unsigned ERR_POOLWR = 6;
  localparam int unsigned ERR_AMISORDER = 7;
  localparam int unsigned ERR_ASHORT = 8;
  localparam int unsigned ERR_ANOTLAST = 9;
  localparam int unsigned ERR_BITS = 10;

  // NUMBER TYPES
  typedef logic signed [IN_W-1:0] in_part_t;
  typedef logic signed [R_W-1:0] r_part_t;
  typedef logic signed [W_W-1:0] w_part_t;
  typedef logic signed [YH_W-1:0] yh_part_t;
  typedef logic signed [E_W-1:0] e_part_t;
  typedef logic [D_W-1:0] dist_t;
  typedef logic signed [AMP_W-1:0] amp_t;
  typedef logic [NODE_W-1:0] nodes_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [BUDGET_W-1:0] budget_t;
  typedef logic [TOPUP_W-1:0] topup_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [MAX_BITS*LLR_W-1:0] llr_bytes_t;  // byte 0 first, output order

  typedef struct packed {
    in_part_t im;
    in_part_t re;
  } in_cplx_t;

  typedef struct packed {
    r_part_t im;
    r_part_t re;
  } r_cplx_t;

  typedef struct packed {
    w_part_t im;
    w_part_t re;
  } w_cplx_t;

  typedef struct packed {
    yh_part_t im;
    yh_part_t re;
  } yh_cplx_t;

  typedef struct packed {
    e_part_t im;
    e_part_t re;
  } e_cplx_t;

  typedef struct packed {
    amp_t q;
    amp_t i;
  } sym_t;

  typedef logic signed [G_W-1:0] g_part_t;

  typedef struct packed {
    g_part_t im;
    g_part_t re;
  } g_cplx_t;

  // Four antennas of one beat, antenna 0 in the low bits
  typedef in_cplx_t [NUM_ANT-1:0] ant_vec_t;

  // Matrices are indexed [row][column]; only the upper triangle of R is used
  typedef r_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] r_mat_t;
  typedef w_cplx_t [MAX_LAYERS-1:0][NUM_ANT-1:0] w_mat_t;
  typedef logic [MAX_LAYERS-1:0][1:0] order_t;  // order[k] is the layer at level k

  // DESCRIPTOR
  typedef struct packed {
    logic [8:0] first_prb;
    logic [8:0] num_prb;
    logic [3:0] num_sym;
    logic [2:0] layers;
    logic [3:0] qm;
    logic [3:0] group;
    logic [1:0] order_mode;
    logic [2:0] radius_mode;
    logic unlimited;
    logic stat_en;
    logic soft_en;
    logic post;
    logic [1:0] frac;
    logic [1:0] apr_frac;
    budget_t avg;
    budget_t cap;
    logic [6:0] clip;
    logic [7:0] alloc_num;
  } desc_t;

  // Per-RE configuration taken from the descriptor
  typedef struct packed {
    logic [2:0] layers;
    logic [3:0] qm;
    logic [2:0] radius_mode;
    logic unlimited;
    logic stat_en;
    logic soft_en;
    logic post;
    logic [1:0] frac;
    logic [1:0] apr_frac;
    budget_t avg;
    budget_t cap;
    logic [6:0] clip;
  } re_cfg_t;

  typedef logic [AGE_W-1:0] age_t;  // completion age, low bits of seq

  // RE TAG
  typedef struct packed {
    logic [SEQ_W-1:0] seq;  // slot is seq mod 512
    logic [TAG_W-1:0] alloc;
    logic [GRP_W-1:0] grp;  // R store entry
    logic [INDEX_W-1:0] index;  // RE index within the allocation
    logic first_in_group;
    logic last_in_group;
    logic last_in_alloc;
    logic erased;
    logic zapr;  // soft RE running with zero a priori
    time_t arrival;
    re_cfg_t cfg;
  } re_tag_t;

  // Ingest to QR, one group
  typedef struct packed {
    logic [GRP_W-1:0] grp;
    logic [2:0] layers;
    logic [3:0] qm;
    logic [1:0] order_mode;
    ant_vec_t [MAX_LAYERS-1:0] h;  // h[l] is layer l's column
    ant_vec_t pilot;  // first received vector, zero when it never arrived
    logic soft_en;
  } qr_in_t;

  // QR to look-ahead: a soft group's channel with L >= 2, written into the
  // record that QR took when it accepted the group
  typedef struct packed {
    logic [LA_REC_W-1:0] rec;
    logic [3:0] sh;
    ant_vec_t [MAX_LAYERS-1:0] h;  // h[l] is layer l's column, before the exponent
    // Gram matrix of Hn in layer order; only the upper triangle is used and
    // the diagonal's imaginary part is zero
    g_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] g;
  } la_grp_t;

  // QR to look-ahead: the group's order, once QR has fixed it
  typedef struct packed {
    logic [LA_REC_W-1:0] rec;
    order_t order;
  } la_ord_t;

  // Look-ahead to rotation: one soft RE's path above the leaf, by level
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    sym_t [MAX_LAYERS-1:1] path;
  } la_path_t;

  // QR output, one group
  typedef struct packed {
    logic [GRP_W-1:0] grp;
    logic [2:0] layers;
    logic [3:0] sh;
    order_t order;
    logic [MAX_LAYERS-1:0] zdiag;  // by level
    r_mat_t r;
  } rentry_t;

  typedef struct packed {
    rentry_t rent;
    w_mat_t  w;
  } qr_out_t;

  // Ingest to rotation, one RE
  typedef struct packed {
    re_tag_t tag;
    ant_vec_t y;
    logic [15:0] nv;
    llr_bytes_t la;  // a priori bytes, zero unless soft
  } rx_re_t;

  // Rotation output with the first descent, indexed by level. For a soft RE
  // ped includes the a priori costs of the descent's symbols.
  typedef struct packed {
    re_tag_t tag;
    yh_cplx_t [MAX_LAYERS-1:0] yh;
    sym_t [MAX_LAYERS-1:0] babai;
    e_cplx_t [MAX_LAYERS-1:0] e;
    dist_t [MAX_LAYERS-1:0] ped;
    logic [INVN_W-1:0] invn;
    logic signed [LSH_W-1:0] lsh;
    dist_t rclip;
    cost_t [MAX_BITS-1:0] cost;  // level-indexed, bit k*Qm+q
    logic [MAX_BITS-1:0] prefer;  // level-indexed
    llr_bytes_t la;  // a priori bytes for the a priori RAM
  } rot_out_t;

  // Dispatcher to engine, one RE
  typedef struct packed {
    rot_out_t rot;
    rentry_t rent;
    nodes_t grant;
    time_t finish_by;
    budget_t cap_eff;  // C' at dispatch
  } eng_load_t;

  // Engine to LLR unit, one finished RE
  typedef struct packed {
    re_tag_t tag;
    order_t order;
    logic [MAX_LAYERS-1:0] zdiag;
    nodes_t nodes;
    nodes_t grant;  // node limit of the last turn
    nodes_t held;  // grant with every top-up served, for the pool
    logic exh;
    logic capl;
    logic cut;
    logic nlim;
    logic done;
    logic tail;
    dist_t d_ml;
    logic [MAX_BITS-1:0] ml_bits;  // level-indexed, bit k*Qm+q
    dist_t [MAX_BITS-1:0] lam;  // level-indexed
    logic [INVN_W-1:0] invn;
    logic signed [LSH_W-1:0] lsh;
    dist_t rclip;
    cost_t [MAX_BITS-1:0] cost;  // level-indexed
    logic [MAX_BITS-1:0] prefer;  // level-indexed
  } eng_done_t;

  // Credit returned to the pool when the LLR unit takes a completion
  typedef struct packed {
    logic unlimited;
    budget_t avg;
    nodes_t grant;
    nodes_t nodes;
  } pool_credit_t;

  // STATUS BEAT
  typedef struct packed {
    logic [30:0] zero;
    logic zapr;
    logic [MAX_BITS-1:0] hard;  // output order, bit 0 first
    logic [INDEX_W-1:0] index;
    logic tail;
    logic done;
    logic nlim;
    logic zdiag;
    logic erased;
    logic cut;
    logic capl;
    logic exh;
    logic [TAG_W-1:0] alloc;
    nodes_t grant;
    nodes_t nodes;
  } stat_beat_t;

  // LLR unit to the reorder buffer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [MAX_BITS*LLR_W-1:0] llr;  // byte 0 first, output order
    logic [5:0] nbytes;
    logic last_in_alloc;
    logic stat_en;
    stat_beat_t stat;
  } rob_rec_t;

  // Ingest to dispatch and engines: cap of an allocation that has started
  typedef struct packed {budget_t cap;} cap_bcast_t;

  // HELPERS
  function automatic int side_top(input logic [3:0] qm);
    case (qm)
      4'd2: return 1;
      4'd4: return 3;
      4'd6: return 7;
      default: return 15;
    endcase
  endfunction

  function automatic dist_t add_sat(input dist_t a, input dist_t b);
    logic [D_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[D_W] ? DMAX : sum[D_W-1:0];
  endfunction

  function automatic dist_t add3_sat(input dist_t a, input dist_t b, input dist_t c);
    logic [D_W+1:0] sum;
    sum = {2'b0, a} + {2'b0, b} + {2'b0, c};
    return (sum[D_W+1:D_W] != '0) ? DMAX : sum[D_W-1:0];
  endfunction

  // The product bits below the distance LSB are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dist_t square_dist(input logic [E_W:0] diff);
    logic [E_W:0] mag;
    logic [ 47:0] square;
    mag = diff[E_W] ? (~diff + 1'b1) : diff;
    square = 48'(mag[23:0]) * 48'(mag[23:0]);
    if (mag[E_W:24] != '0) return DMAX;
    return square[47:16];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every RE in flight holds a reorder slot, so the low AGE_W bits of two
  // sequence numbers are less than half their range apart.
  function automatic logic age_older(input age_t a, input age_t b);
    age_t diff;
    diff = a - b;
    return diff[AGE_W-1];
  endfunction

  function automatic logic [5:0] re_bytes(input logic [2:0] layers, input logic [3:0] qm);
    return 6'(layers * qm);
  endfunction

endpackage
