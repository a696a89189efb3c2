// Smallest of a few candidates by increment, then column, then row, in one compare step.
module hsd_engine_min
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    parameter  int unsigned WAYS  = 8,
    localparam int unsigned KEY_W = 1 + D_W + 2 * AMP_INDEX_W
) (
    input  pick_t [WAYS-1:0] pick_in,
    output pick_t            pick_out,
    output logic  [WAYS-1:0] pick_win
);

  logic [WAYS-1:0][KEY_W-1:0] key;
  logic [WAYS-1:0][WAYS-1:0] beats;  // beats[a][b]: a goes ahead of b
  logic [WAYS-1:0] win;

  // An empty candidate sorts last
  always_comb begin
    for (int a = 0; a < int'(WAYS); a++) begin
      key[a] = {!pick_in[a].valid, pick_in[a].inc, pick_in[a].col, pick_in[a].row};
    end
  end

  // Equal keys go to the lower input, so exactly one input wins
  always_comb begin
    beats = '0;
    for (int a = 0; a < int'(WAYS); a++) begin
      for (int b = a + 1; b < int'(WAYS); b++) begin
        beats[b][a] = key[b] < key[a];
        beats[a][b] = !beats[b][a];
      end
    end
    for (int a = 0; a < int'(WAYS); a++) begin
      win[a] = 1'b1;
      for (int b = 0; b < int'(WAYS); b++) begin
        if (b != a) win[a] &= beats[a][b];
      end
    end
  end

  assign pick_win = win;

  always_comb begin
    pick_out = '0;
    for (int a = 0; a < int'(WAYS); a++) begin
      if (win[a]) pick_out |= pick_in[a];
    end
  end

endmodule
