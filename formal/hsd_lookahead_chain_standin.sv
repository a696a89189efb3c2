// Stand-in for the look-ahead chain in the ordering proof, carrying identities instead of arithmetic.
module hsd_lookahead_chain
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned LATENCY = LA_CHAIN_LATENCY
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        frame_chain_valid,
    input  logic                                        frame_chain_token,
    input  la_bundle_t                                  frame_chain_bundle,
    input  g_cplx_t    [MAX_LAYERS-1:0][MAX_LAYERS-1:0] frame_chain_g,
    input  order_t                                      frame_chain_order,
    output logic                                        chain_frame_valid,
    output la_path_t                                    chain_frame_path
);

  localparam int unsigned ID_W = AMP_W;

  // The path of a searched RE holds, level by level, the identities that the
  // intake saw (channel word, diagonal) and that the chain sees (G above the
  // diagonal, G on it, the order), and a marker with the exponent. A token's
  // path is zero, as in the chain itself.
  la_path_t path_in;
  logic [$bits(order_t)-1:0] order_bits;

  assign order_bits = frame_chain_order;

  always_comb begin
    path_in = '0;
    path_in.seq = frame_chain_bundle.seq;
    if (!frame_chain_token) begin
      path_in.path[1].i = amp_t'(frame_chain_bundle.z[0].re[ID_W-1:0]);
      path_in.path[1].q = amp_t'(frame_chain_bundle.z[0].im[ID_W-1:0]);
      path_in.path[2].i = amp_t'(frame_chain_g[0][1].re[LA_CHAIN_SHIFT+:ID_W]);
      path_in.path[2].q = amp_t'(frame_chain_g[0][0].re[ID_W-1:0]);
      path_in.path[3].i = amp_t'(order_bits[ID_W-1:0]);
      path_in.path[3].q = amp_t'({1'b1, frame_chain_bundle.qm});
    end
  end

  logic [LATENCY-1:0] valid_q;
  la_path_t [LATENCY-1:0] path_q;

  // The data is reset as well, unlike in the real pipeline, so that the
  // proof starts from fewer states.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      path_q  <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], frame_chain_valid};
      path_q  <= {path_q[LATENCY-2:0], path_in};
    end
  end


  assign chain_frame_valid = valid_q[LATENCY-1];
  assign chain_frame_path  = path_q[LATENCY-1];

endmodule
