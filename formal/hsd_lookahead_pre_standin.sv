// Stand-in for the look-ahead intake in the ordering proof, carrying identities instead of arithmetic.
module hsd_lookahead_pre
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        frame_pre_valid,
    input  rx_re_t                      frame_pre_re,
    input  logic       [           3:0] frame_pre_sh,
    input  ant_vec_t   [MAX_LAYERS-1:0] frame_pre_h,
    input  g_part_t    [MAX_LAYERS-1:0] frame_pre_gdiag,
    output logic                        pre_frame_valid,
    output la_bundle_t                  pre_frame_bundle
);

  localparam int unsigned ID_W = AMP_W;

  // What the bundle carries of the RE and its record: the sequence number,
  // and the record's identity as read from its exponent, first channel word
  // and first diagonal entry.
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [3:0] sh;
    logic [ID_W-1:0] channel;
    logic [ID_W-1:0] diag;
  } carry_t;

  logic [LA_PRE_LATENCY-1:0] valid_q;
  carry_t [LA_PRE_LATENCY-1:0] carry_q;
  carry_t carry_in;

  assign carry_in.seq = frame_pre_re.tag.seq;
  assign carry_in.sh = frame_pre_sh;
  assign carry_in.channel = frame_pre_h[0][0].re[ID_W-1:0];
  assign carry_in.diag = frame_pre_gdiag[0][ID_W-1:0];

  // The data is reset as well, unlike in the real pipeline, so that the
  // proof starts from fewer states.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      carry_q <= '0;
    end else begin
      valid_q <= {valid_q[LA_PRE_LATENCY-2:0], frame_pre_valid};
      carry_q <= {carry_q[LA_PRE_LATENCY-2:0], carry_in};
    end
  end


  always_comb begin
    pre_frame_bundle         = '0;
    pre_frame_bundle.seq     = carry_q[LA_PRE_LATENCY-1].seq;
    pre_frame_bundle.qm      = carry_q[LA_PRE_LATENCY-1].sh;
    pre_frame_bundle.z[0].re = LA_Z_W'(carry_q[LA_PRE_LATENCY-1].channel);
    pre_frame_bundle.z[0].im = LA_Z_W'(carry_q[LA_PRE_LATENCY-1].diag);
  end

  assign pre_frame_valid = valid_q[LA_PRE_LATENCY-1];

endmodule
