// Zigzag order and offsets of one dimension of a level.
module hsd_engine_dim
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    localparam int unsigned DIFF_W = E_W + 1,
    localparam int unsigned SPAN   = 2 * SIDE_MAX - 1
) (
    input  e_part_t                            x,
    input  logic    [SIDE_MAX-1:0][MULT_W-1:0] mult,      // r times 0 to 15
    input  logic    [SIDE_MAX-1:0][  MULT_W:0] mult_neg,  // r times 0 to -15
    input  logic    [         3:0]             qm,
    output narrow_t [SIDE_MAX-1:0]             dim_diff,  // x - r t in zigzag order
    output index_t  [SIDE_MAX-1:0]             dim_zig    // amplitude index in zigzag order
);

  // Entry m + 15 holds multiple m; the last entry pads the list to a power of two
  logic [SPAN:0][DIFF_W-1:0] diff;
  logic [SPAN:0] above;  // x > r m, m = -15 .. 15
  logic [SIDE_MAX-1:0][DIFF_W-1:0] amp_diff;
  int top;

  assign top = side_top(qm);

  // Position of multiple m in the sign list. An amplitude index past the side
  // of a small constellation gives an m above 15, which is clamped and never
  // read. The result is set and returned once for the coverage tool.
  function automatic logic [4:0] span_index(input int m);
    logic [4:0] index;
    if (m > int'(SIDE_MAX) - 1) begin
      index = 5'(SPAN - 1);
    end else begin
      index = 5'(m + int'(SIDE_MAX) - 1);
    end
    return index;
  endfunction

  // OFFSETS
  // Each sign test compares x with its multiple beside the subtraction, so
  // the zigzag order does not wait for a sum and its zero test.
  always_comb begin
    for (int m = 0; m < int'(SPAN); m++) begin
      if (m < int'(SIDE_MAX) - 1) begin
        diff[m]  = DIFF_W'(x) + DIFF_W'(mult[SIDE_MAX-1-m]);
        above[m] = $signed(DIFF_W'(x)) > $signed(DIFF_W'($signed(mult_neg[SIDE_MAX-1-m])));
      end else begin
        diff[m]  = DIFF_W'(x) - DIFF_W'(mult[m-(SIDE_MAX-1)]);
        above[m] = $signed(DIFF_W'(x)) > $signed(DIFF_W'(mult[m-(SIDE_MAX-1)]));
      end
    end
    diff[SPAN]  = '0;
    above[SPAN] = 1'b0;
  end

  // ZIGZAG ORDER
  // r is never negative, so x > r m holds for every multiple below some point
  // and for none above it. The zigzag order is therefore a constant function
  // of that point, one table per constellation, and the comparisons only
  // select a row of the table.
  typedef logic [SIDE_MAX-1:0][SIDE_MAX-1:0] order_t;  // [position][amplitude index], one-hot

  // Order when exactly the first `split` multiples compare above
  function automatic order_t zigzag(input int split, input int last);
    order_t order;
    int slice, low, high;
    order = '0;
    slice = 0;
    for (int t = -(last - 1); t <= last - 1; t += 2) begin
      if (t + int'(SIDE_MAX) - 1 < split) slice++;
    end
    low = slice;
    high = slice;
    order[0][slice] = 1'b1;
    for (int p = 1; p <= last; p++) begin
      // Between the two candidates, the lower one goes first when x is not above their midpoint
      if (low == 0 || (high < last && low + high - last + int'(SIDE_MAX) - 1 < split)) begin
        high++;
        order[p][high] = 1'b1;
      end else begin
        low--;
        order[p][low] = 1'b1;
      end
    end
    return order;
  endfunction

  function automatic order_t [SPAN:0] zigzag_table(input int last);
    order_t [SPAN:0] table_rows;
    for (int split = 0; split <= int'(SPAN); split++) begin
      table_rows[split] = zigzag(split, last);
    end
    return table_rows;
  endfunction

  localparam order_t [SPAN:0] ORDER_4 = zigzag_table(1);
  localparam order_t [SPAN:0] ORDER_16 = zigzag_table(3);
  localparam order_t [SPAN:0] ORDER_64 = zigzag_table(7);
  localparam order_t [SPAN:0] ORDER_256 = zigzag_table(15);

  logic [SPAN:0] split;  // one-hot: the number of multiples above
  order_t order;

  always_comb begin
    for (int e = 0; e <= int'(SPAN); e++) begin
      split[e] = (e == 0 || above[e-1]) && (e == int'(SPAN) || !above[e]);
    end
  end

  always_comb begin
    order = '0;
    for (int e = 0; e <= int'(SPAN); e++) begin
      if (split[e]) begin
        case (qm)
          4'd2: order |= ORDER_4[e];
          4'd4: order |= ORDER_16[e];
          4'd6: order |= ORDER_64[e];
          default: order |= ORDER_256[e];
        endcase
      end
    end
  end

  // Offset of each amplitude index
  always_comb begin
    for (int a = 0; a < int'(SIDE_MAX); a++) begin
      amp_diff[a] = diff[span_index(2*a-top)];
    end
  end

  always_comb begin
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      logic [DIFF_W-1:0] picked;
      picked = '0;
      dim_zig[p] = '0;
      for (int a = 0; a < int'(SIDE_MAX); a++) begin
        if (order[p][a]) begin
          picked |= amp_diff[a];
          dim_zig[p] |= index_t'(a);
        end
      end
      // An offset of -2^24 fits the narrow part but its square does not.
      dim_diff[p].value = picked[NARROW_W-1:0];
      dim_diff[p].fits = (picked[DIFF_W-1:NARROW_W-1] == '0 || picked[DIFF_W-1:NARROW_W-1] == '1)
          && !(picked[NARROW_W-1] && picked[NARROW_W-2:0] == '0);
    end
  end

endmodule
