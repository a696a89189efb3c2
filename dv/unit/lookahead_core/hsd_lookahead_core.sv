// Testbench top with the look-ahead intake and chain side by side.
module hsd_lookahead_core
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        frame_pre_valid,
    input  rx_re_t                                      frame_pre_re,
    input  logic       [           3:0]                 frame_pre_sh,
    input  ant_vec_t   [MAX_LAYERS-1:0]                 frame_pre_h,
    input  g_part_t    [MAX_LAYERS-1:0]                 frame_pre_gdiag,
    output logic                                        pre_frame_valid,
    output la_bundle_t                                  pre_frame_bundle,
    input  logic                                        frame_chain_valid,
    input  logic                                        frame_chain_token,
    input  la_bundle_t                                  frame_chain_bundle,
    input  g_cplx_t    [MAX_LAYERS-1:0][MAX_LAYERS-1:0] frame_chain_g,
    input  order_t                                      frame_chain_order,
    output logic                                        chain_frame_valid,
    output la_path_t                                    chain_frame_path
);

  hsd_lookahead_pre u_pre (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_pre_valid (frame_pre_valid),
      .frame_pre_re    (frame_pre_re),
      .frame_pre_sh    (frame_pre_sh),
      .frame_pre_h     (frame_pre_h),
      .frame_pre_gdiag (frame_pre_gdiag),
      .pre_frame_valid (pre_frame_valid),
      .pre_frame_bundle(pre_frame_bundle)
  );

  hsd_lookahead_chain u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_chain_valid (frame_chain_valid),
      .frame_chain_token (frame_chain_token),
      .frame_chain_bundle(frame_chain_bundle),
      .frame_chain_g     (frame_chain_g),
      .frame_chain_order (frame_chain_order),
      .chain_frame_valid (chain_frame_valid),
      .chain_frame_path  (chain_frame_path)
  );

endmodule
