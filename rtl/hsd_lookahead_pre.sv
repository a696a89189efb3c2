// Look-ahead intake of one soft RE in layer order, before its group's order is known.
module hsd_lookahead_pre
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        frame_pre_valid,
    input  rx_re_t                      frame_pre_re,
    input  logic       [           3:0] frame_pre_sh,
    input  ant_vec_t   [MAX_LAYERS-1:0] frame_pre_h,
    input  g_part_t    [MAX_LAYERS-1:0] frame_pre_gdiag,  // real part of G[l][l]
    output logic                        pre_frame_valid,
    output la_bundle_t                  pre_frame_bundle
);

  localparam int unsigned ST_DIM_I = 1 + LA_DIM_LATENCY;  // in-phase moments out
  localparam int unsigned ST_VAR = ST_DIM_I + 1;  // quadrature moments out
  localparam int unsigned ST_WEIGHT = ST_VAR + 1;
  localparam int unsigned ST_MATCH = 4;  // matched filter out
  localparam int unsigned ST_LATE = ST_WEIGHT + 2;  // late fields out of their delay
  localparam int unsigned ST_LAST = LA_PRE_LATENCY - 1;
  localparam int unsigned COST_UNITS = MAX_BITS / LEVEL_BITS;
  localparam int unsigned PRIOR_PROD_W = LA_WEIGHT_W + LA_MEAN_W + 1;
  localparam int unsigned PRIOR_SHIFT = LA_MOMENT_FRAC + LA_CHAIN_SHIFT;
  localparam int unsigned DIAG_SUM_W = LA_WEIGHT_W + 2;
  localparam int unsigned BYTE_W = $clog2(MAX_BITS);
  localparam int unsigned MAG_W = LLR_W - 1;

  // Fields that the last stages read, delayed from the input stage
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [2:0] layers;
    logic [3:0] qm;
    logic [1:0] apr_frac;
    logic [11:0] nv_m;
    logic [3:0] nv_e;
    logic [3:0] sh;
    g_part_t [MAX_LAYERS-1:0] gdiag;
    llr_bytes_t la;
  } late_t;

  typedef struct packed {
    la_mean_t im;
    la_mean_t re;
  } mean_pair_t;

  logic [LA_PRE_LATENCY:1] valid_q;

  ant_vec_t y_q;
  logic [15:0] nv_q;
  logic [SEQ_W-1:0] seq_q;
  logic [2:0] layers_q;
  logic [3:0] qm_q;
  logic [1:0] apr_frac_q;
  logic [3:0] sh_q;
  ant_vec_t [MAX_LAYERS-1:0] h_q;
  g_part_t [MAX_LAYERS-1:0] gdiag_q;
  llr_bytes_t la_in;
  llr_bytes_t la_q;

  logic [2:0] half;
  logic quad;
  la_tau_t [MAX_LAYERS-1:0][LA_DIM_BITS-1:0] tau;
  la_rho_t [MAX_LAYERS-1:0][LA_DIM_BITS-1:0] rho;
  logic [MAX_LAYERS-1:0] dim_valid;
  la_mean_t [MAX_LAYERS-1:0] dim_mean;
  la_var_t [MAX_LAYERS-1:0] dim_var;
  la_mean_t [MAX_LAYERS-1:0] mean_i_q;
  la_var_t [MAX_LAYERS-1:0] var_i_q;
  la_var_t [MAX_LAYERS-1:0] var_q;
  mean_pair_t [MAX_LAYERS-1:0] mean_q[ST_WEIGHT:ST_LAST];
  la_weight_t [MAX_LAYERS-1:0] weight;

  logic match_valid;
  la_z_t [MAX_LAYERS-1:0] match_z;
  la_z_t [MAX_LAYERS-1:0] late_z;

  late_t late_in;
  late_t late;
  logic [SEQ_W-1:0] seq_late_q;
  logic [2:0] layers_late_q;
  logic [3:0] qm_late_q;
  g_part_t [MAX_LAYERS-1:0] gdiag_late_q;
  cost_scale_t scale;
  level_apr_t [COST_UNITS-1:0] apr;
  la_prior_t [MAX_LAYERS-1:0] prior_q;
  logic [MAX_LAYERS-1:0][LA_DIAG_W-1:0] diag_q;
  la_z_t [MAX_LAYERS-1:0] z_q;
  cost_t [MAX_BITS-1:0] cost;
  logic [MAX_BITS-1:0] prefer;

  // VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LA_PRE_LATENCY-1:1], frame_pre_valid};
    end
  end

  // INPUT STAGE
  // A ZAPR RE is taken with zero a priori whatever its bytes hold.
  assign la_in = frame_pre_re.tag.zapr ? '0 : frame_pre_re.la;

  always_ff @(posedge clk) begin
    if (frame_pre_valid) begin
      y_q <= frame_pre_re.y;
      nv_q <= frame_pre_re.nv;
      seq_q <= frame_pre_re.tag.seq;
      layers_q <= frame_pre_re.tag.cfg.layers;
      qm_q <= frame_pre_re.tag.cfg.qm;
      apr_frac_q <= frame_pre_re.tag.cfg.apr_frac;
      la_q <= la_in;
      sh_q <= frame_pre_sh;
      h_q <= frame_pre_h;
      gdiag_q <= frame_pre_gdiag;
    end
  end

  // BIT MOMENTS
  // The in-phase bits of every layer go to the dimension units in the first
  // cycle after the input and the quadrature bits in the second.
  assign quad = valid_q[2];
  assign half = qm_q[3:1];

  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_layer
    for (genvar i = 0; i < LA_DIM_BITS; i++) begin : g_bit
      logic [BYTE_W-1:0] byte_index;
      logic signed [LLR_W-1:0] la_byte;
      logic [MAG_W-1:0] magnitude;
      logic [MAG_W+3-1:0] scaled;
      logic [6:0] index;
      logic [16:0] tanh;
      logic [16:0] sech2;

      assign byte_index = BYTE_W'(l) * BYTE_W'(qm_q) + BYTE_W'(2 * i) + BYTE_W'(quad);
      assign la_byte = la_q[LLR_W*int'(byte_index)+:LLR_W];
      assign magnitude = (la_byte == -LLR_W'(128)) ? MAG_W'(127)
          : (la_byte < 0) ? MAG_W'(-la_byte) : MAG_W'(la_byte);
      assign scaled = (MAG_W + 3)'(magnitude) << (2'd3 - apr_frac_q);
      assign index = (scaled > (MAG_W + 3)'(127)) ? 7'd127 : scaled[6:0];

      hsd_lookahead_moment_rom u_rom (
          .index(index),
          .tanh (tanh),
          .sech2(sech2)
      );

      assign tau[l][i] = (la_byte < 0) ? -la_tau_t'(tanh) : la_tau_t'(tanh);
      assign rho[l][i] = sech2;
    end

    assign dim_valid[l] = valid_q[1] || valid_q[2];

    hsd_lookahead_dim u_dim (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(dim_valid[l]),
        .in_half (half),
        .in_tau  (tau[l]),
        .in_rho  (rho[l]),
        .out_mean(dim_mean[l]),
        .out_var (dim_var[l])
    );

    // LEVEL MOMENTS
    always_ff @(posedge clk) begin
      if (valid_q[ST_DIM_I]) begin
        mean_i_q[l] <= dim_mean[l];
        var_i_q[l]  <= dim_var[l];
      end
      if (valid_q[ST_VAR]) begin
        mean_q[ST_WEIGHT][l].re <= mean_i_q[l];
        mean_q[ST_WEIGHT][l].im <= dim_mean[l];
        var_q[l] <= (var_i_q[l] + dim_var[l] < la_var_t'(LA_VARIANCE_MIN)) ? la_var_t'(LA_VARIANCE_MIN)
            : var_i_q[l] + dim_var[l];
      end
    end

    // PRIOR WEIGHT
    hsd_lookahead_weight u_weight (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (valid_q[ST_WEIGHT]),
        .in_var    (var_q[l]),
        .in_nv_m   (late.nv_m),
        .in_nv_e   (late.nv_e),
        .in_sh     (late.sh),
        .out_weight(weight[l])
    );

    // PRIOR TERM, LOADED DIAGONAL AND MATCHED FILTER
    always_ff @(posedge clk) begin
      if (valid_q[ST_LAST]) begin
        prior_q[l].re <= prior_part(weight[l], mean_q[ST_LAST][l].re);
        prior_q[l].im <= prior_part(weight[l], mean_q[ST_LAST][l].im);
        diag_q[l] <= LA_DIAG_W'((DIAG_SUM_W'(gdiag_late_q[l]) + DIAG_SUM_W'(weight[l])
            + DIAG_SUM_W'(1 << (LA_CHAIN_SHIFT - 1))) >> LA_CHAIN_SHIFT);
        z_q[l] <= late_z[l];
      end
    end
  end

  for (genvar n = ST_WEIGHT + 1; n <= ST_LAST; n++) begin : g_mean
    always_ff @(posedge clk) begin
      if (valid_q[n-1]) begin
        mean_q[n] <= mean_q[n-1];
      end
    end
  end

  // MATCHED FILTER
  hsd_lookahead_match u_match (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[1]),
      .in_h     (h_q),
      .in_y     (y_q),
      .in_sh    (sh_q),
      .out_valid(match_valid),
      .out_z    (match_z)
  );

  hsd_lookahead_delay #(
      .WIDTH($bits(match_z)),
      .DELAY(ST_LAST - ST_MATCH)
  ) u_match_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(match_valid),
      .in_data (match_z),
      .out_data(late_z)
  );

  // LATE FIELDS
  // The delay's output holds for the two cycles from ST_LATE, which covers
  // the weight's product and scale stages and the first cost stage.
  always_comb begin
    late_in.seq = seq_q;
    late_in.layers = layers_q;
    late_in.qm = qm_q;
    late_in.apr_frac = apr_frac_q;
    late_in.nv_m = nv_q[11:0];
    late_in.nv_e = nv_q[15:12];
    late_in.sh = sh_q;
    late_in.gdiag = gdiag_q;
    late_in.la = la_q;
  end

  hsd_lookahead_delay #(
      .WIDTH($bits(late_t)),
      .DELAY(ST_LATE - 1)
  ) u_late_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[1]),
      .in_data (late_in),
      .out_data(late)
  );

  always_ff @(posedge clk) begin
    if (valid_q[ST_LAST-1]) begin
      seq_late_q <= late.seq;
      layers_late_q <= late.layers;
      qm_late_q <= late.qm;
      gdiag_late_q <= late.gdiag;
    end
  end

  // A PRIORI COSTS
  // Bytes past the RE's L Qm bits are cleared, so their costs and preferred
  // bits are zero.
  assign scale.mant = (late.nv_m == '0) ? 12'd1 : late.nv_m;
  assign scale.shift = COST_SHIFT_W'(late.nv_e) + COST_SHIFT_W'({late.sh, 1'b0}) + COST_SHIFT_W'(4)
      - COST_SHIFT_W'(late.apr_frac);

  always_comb begin
    for (int unsigned b = 0; b < MAX_BITS; b++) begin
      apr[b/LEVEL_BITS][b%LEVEL_BITS] = (b < int'(re_bytes(late.layers, late.qm))) ?
          late.la[LLR_W*b+:LLR_W] : '0;
    end
  end

  for (genvar u = 0; u < COST_UNITS; u++) begin : g_cost
    hsd_rotate_cost u_cost (
        .clk   (clk),
        .en    (valid_q[ST_LAST-1] || valid_q[ST_LAST]),
        .apr   (apr[u]),
        .scale (scale),
        .cost  (cost[u*LEVEL_BITS+:LEVEL_BITS]),
        .prefer(prefer[u*LEVEL_BITS+:LEVEL_BITS])
    );
  end

  // OUTPUT
  // The identity fields stay in their registers until the next RE's last stage, a
  // cycle past the output.
  always_comb begin
    pre_frame_bundle.seq = seq_late_q;
    pre_frame_bundle.layers = layers_late_q;
    pre_frame_bundle.qm = qm_late_q;
    pre_frame_bundle.z = z_q;
    pre_frame_bundle.prior = prior_q;
    pre_frame_bundle.diag = diag_q;
    pre_frame_bundle.cost = cost;
    pre_frame_bundle.prefer = prefer;
  end

  assign pre_frame_valid = valid_q[LA_PRE_LATENCY];

  // rnd(g m, 28), g m in chain units
  function automatic la_prior_part_t prior_part(input la_weight_t weight_value,
                                                input la_mean_t mean);
    logic signed [PRIOR_PROD_W-1:0] product;
    product = PRIOR_PROD_W'($signed({1'b0, weight_value})) * PRIOR_PROD_W'(mean);
    return la_prior_part_t'((product + (PRIOR_PROD_W'(1) <<< (PRIOR_SHIFT - 1))) >>> PRIOR_SHIFT);
  endfunction

endmodule
