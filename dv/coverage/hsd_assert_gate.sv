// Holds the top level's assertions off until its first reset has ended.
module hsd_assert_gate (
    input logic rst_n
);

  // Flops start at random values in this build, and a synchronized reset that
  // starts low makes no edge, so until the first reset the checkers would judge
  // state that no reset has touched. Checking starts after that reset.
  initial begin
    $assertoff;
    @(negedge rst_n);
    @(posedge rst_n);
    $asserton;
  end

endmodule

bind hsd_top hsd_assert_gate u_assert_gate (.rst_n(rst_n));
