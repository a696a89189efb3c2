// Testbench top with the look-ahead intake and chain side by side.
module hsd_lookahead_core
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

endmodule
