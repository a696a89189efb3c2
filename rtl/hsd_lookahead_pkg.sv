// Widths and records of the look-ahead datapath.
package hsd_lookahead_pkg;

  import hsd_pkg::*;

  // LATENCIES
  localparam int unsigned LA_PRE_LATENCY = 14;  // RE and record in, bundle out
  localparam int unsigned LA_CHAIN_LATENCY = 31;  // bundle, G and order in, path out

  localparam int unsigned LA_DIM_LATENCY = 6;  // one dimension's moments

  // WIDTHS
  localparam int unsigned LA_DIM_BITS = 4;  // bits of one dimension at 256-QAM
  localparam int unsigned LA_MOMENT_FRAC = 16;
  localparam int unsigned LA_TAU_W = 18;  // signed
  localparam int unsigned LA_RHO_W = 17;
  localparam int unsigned LA_MU_W = 20;
  localparam int unsigned LA_SQ_W = 24;
  localparam int unsigned LA_MEAN_W = 21;  // signed
  localparam int unsigned LA_VAR_W = 25;
  localparam int unsigned LA_RECIP_INDEX_W = 8;  // table points
  localparam int unsigned LA_RECIP_STEP_W = 8;  // interpolated between points
  localparam int unsigned LA_RECIP_FRAC = 18;
  localparam int unsigned LA_RECIP_W = LA_RECIP_FRAC + 1;
  localparam int unsigned LA_WEIGHT_W = 40;  // g_l, G units
  localparam int unsigned LA_CHAIN_SHIFT = 12;  // chain units are 2^12 G units
  localparam int unsigned LA_MATCH_W = 35;  // z_l on the raw channel, signed
  localparam int unsigned LA_Z_W = 38;  // z_l 2^sh in chain units, full scale 2^36
  localparam int unsigned LA_PRIOR_W = 33;  // g_l m_l in chain units
  localparam int unsigned LA_DIAG_W = 29;  // G_ll + g_l in chain units, and the pivot
  localparam int unsigned LA_GC_W = 25;  // G in chain units, signed parts
  localparam int unsigned LA_NUM_W = 26;  // N[k][j] and T_k, signed
  localparam int unsigned LA_RED_W = 39;  // V_k and W_k, signed parts
  localparam int unsigned LA_FACTOR_W = 27;  // U[k][j], signed parts
  localparam int unsigned LA_FACTOR_FRAC = 16;
  localparam int unsigned LA_ALPHA_W = 24;
  localparam int unsigned LA_BETA_W = 40;  // signed parts
  localparam int unsigned LA_CHOICE_W = 44;  // alpha t^2 - 2 beta t + 16 c(t), signed
  localparam int unsigned LA_COST_SHIFT = 16 - LA_CHAIN_SHIFT;  // metric units to chain units
  localparam int unsigned LA_PIVOT_MIN = 1 << 8;  // 2^20 G units, QR's zero-diagonal threshold
  localparam logic [LA_WEIGHT_W-1:0] LA_WEIGHT_MAX = '1;
  localparam int unsigned LA_VARIANCE_MIN = 64;  // 2^-10 squared lattice steps

  typedef logic [LA_WEIGHT_W-1:0] la_weight_t;
  typedef logic signed [LA_TAU_W-1:0] la_tau_t;
  typedef logic [LA_RHO_W-1:0] la_rho_t;
  typedef logic signed [LA_MEAN_W-1:0] la_mean_t;
  typedef logic [LA_VAR_W-1:0] la_var_t;
  typedef logic signed [LA_Z_W-1:0] la_z_part_t;
  typedef logic signed [LA_PRIOR_W-1:0] la_prior_part_t;

  typedef struct packed {
    la_z_part_t im;
    la_z_part_t re;
  } la_z_t;

  typedef logic signed [LA_NUM_W-1:0] la_schur_t;  // T_k

  typedef struct packed {
    logic signed [LA_FACTOR_W-1:0] im;
    logic signed [LA_FACTOR_W-1:0] re;
  } la_factor_t;

  typedef struct packed {
    logic signed [LA_NUM_W-1:0] im;
    logic signed [LA_NUM_W-1:0] re;
  } la_num_t;

  typedef struct packed {
    logic signed [LA_RED_W-1:0] im;
    logic signed [LA_RED_W-1:0] re;
  } la_red_t;

  typedef struct packed {
    logic signed [LA_BETA_W-1:0] im;
    logic signed [LA_BETA_W-1:0] re;
  } la_beta_t;

  typedef struct packed {
    la_prior_part_t im;
    la_prior_part_t re;
  } la_prior_t;

  // Intake results of one soft RE in layer order, waiting for its group's
  // order. Bits are indexed by layer, bit l*Qm+q.
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [2:0] layers;
    logic [3:0] qm;
    la_z_t [MAX_LAYERS-1:0] z;  // z_l 2^sh, chain units
    la_prior_t [MAX_LAYERS-1:0] prior;  // g_l m_l, chain units
    logic [MAX_LAYERS-1:0][LA_DIAG_W-1:0] diag;  // G_ll + g_l, chain units
    cost_t [MAX_BITS-1:0] cost;  // a_b, metric units
    logic [MAX_BITS-1:0] prefer;  // p_b
  } la_bundle_t;

endpackage
