// W rows of the chosen minimum-residual order, one row after another.
module hsd_qr_wchain
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   adv,
    input  logic                                   start,      // the order is final
    input  mr_rec_t                                in_rec,
    input  logic     [MAX_LAYERS-1:0]              in_levels,  // levels below L
    input  hn_cplx_t [MAX_LAYERS-1:0][NUM_ANT-1:0] in_hn,      // H << sh by level
    output order_t                                 out_order,
    output logic     [MAX_LAYERS-1:0]              out_zd,
    output logic     [MAX_LAYERS-1:0][ ROOT_W-1:0] out_rdiag,
    output r_cplx_t  [     PAIRS-1:0]              out_r,
    output w_mat_t                                 out_w
);

  // W[k] = sat_20((Z + 2^(b+16)) >> (b+17)) with Z = M_k V, expanded as
  // Z = M_k conj(Hn) 2^17 - sum over i < k of (M_k conj(R[i][k])) W[i].
  // The products M_k R[i][k] and M_k Hn are formed first and conjugated in
  // the sums, so each row waits for the row above by one product, one sum
  // and the final shift.
  localparam int unsigned STAGES = MR_CHAIN_STAGES;
  localparam int unsigned Y_W = RECIP_W + R_W;
  localparam int unsigned HM_W = RECIP_W + HN_W;
  localparam int unsigned Z_W = 62;
  localparam int unsigned P_W = Y_W + W_W;
  localparam int unsigned BANK = MAX_LAYERS - 1;  // rows below the one just formed

  typedef logic signed [Y_W-1:0] y_part_t;
  typedef logic signed [Z_W-1:0] z_part_t;

  // Z >>> (35 - s) into 20 bits, the rounding term already in Z
  function automatic w_part_t shift_sat(z_part_t value, logic [SHIFT_W-1:0] shift);
    z_part_t shifted;
    shifted = value >>> (SCALE_EXP - 32'(shift));
    if (shifted > z_part_t'((1 <<< (W_W - 1)) - 1)) begin
      return w_part_t'((1 <<< (W_W - 1)) - 1);
    end else if (shifted < -z_part_t'(1 <<< (W_W - 1))) begin
      return w_part_t'(-(1 <<< (W_W - 1)));
    end
    return w_part_t'(shifted);
  endfunction

  // STAGE CHAIN
  logic [STAGES-1:1] stage_q;
  logic [STAGES-1:0] en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (adv) begin
      stage_q <= {stage_q[STAGES-2:1], start};
    end
  end

  assign en = {stage_q, start} & {STAGES{adv}};

  // PRODUCTS WITH M
  order_t order_q;
  logic [MAX_LAYERS-1:0] zd_q;
  logic [MAX_LAYERS-1:0][ROOT_W-1:0] rdiag_q;
  logic [MAX_LAYERS-1:0][SHIFT_W-1:0] shift_q;
  r_cplx_t [PAIRS-1:0] r_q;
  logic [MAX_LAYERS-1:0] on_q;
  y_part_t y_re_q[PAIRS];
  y_part_t y_im_q[PAIRS];
  logic signed [HM_W-1:0] hm_re_q[MAX_LAYERS][NUM_ANT];
  logic signed [HM_W-1:0] hm_im_q[MAX_LAYERS][NUM_ANT];

  // Signed operands: M, and the columns of Hn in the order's levels
  logic signed [RECIP_W:0] recip_s[MAX_LAYERS];
  logic signed [HN_W-1:0] hn_re[MAX_LAYERS][NUM_ANT];
  logic signed [HN_W-1:0] hn_im[MAX_LAYERS][NUM_ANT];

  always_comb begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      recip_s[k] = $signed({1'b0, in_rec.recip[k]});
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        hn_re[k][a] = in_hn[k][a].re;
        hn_im[k][a] = in_hn[k][a].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en[0]) begin
      order_q <= in_rec.order;
      zd_q    <= in_rec.zd;
      rdiag_q <= in_rec.rdiag;
      shift_q <= in_rec.shift;
      r_q     <= in_rec.r;
      on_q    <= in_levels & ~in_rec.zd;
      for (int unsigned id = 0; id < PAIRS; id++) begin
        y_re_q[id] <= Y_W'(recip_s[pair_col(id)] * in_rec.r[id].re);
        y_im_q[id] <= Y_W'(recip_s[pair_col(id)] * in_rec.r[id].im);
      end
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          hm_re_q[k][a] <= HM_W'(recip_s[k] * hn_re[k][a]);
          hm_im_q[k][a] <= HM_W'(recip_s[k] * hn_im[k][a]);
        end
      end
    end
  end

  assign out_order = order_q;
  assign out_zd    = zd_q;
  assign out_r     = r_q;

  assign out_rdiag = rdiag_q;

  // ROW SUMS
  // Z starts as M_k conj(Hn) 2^17 plus the rounding term, and each row above
  // is taken off as soon as it is known.
  z_part_t z_re_q[1:MAX_LAYERS-1][NUM_ANT];
  z_part_t z_im_q[1:MAX_LAYERS-1][NUM_ANT];
  w_cplx_t [NUM_ANT-1:0] w_q[MAX_LAYERS];
  y_part_t bank_y_re_q[BANK];
  y_part_t bank_y_im_q[BANK];
  w_cplx_t [NUM_ANT-1:0] bank_w_q;
  logic signed [P_W:0] prod_re_q[BANK][NUM_ANT];
  logic signed [P_W:0] prod_im_q[BANK][NUM_ANT];
  w_cplx_t [NUM_ANT-1:0] w_next;
  logic [1:0] row_done;  // row whose W is formed in this stage

  // Z - P as two halves, the high half formed for both borrows, because one
  // carry chain of 62 bits leaves too little of the period.
  localparam int unsigned ZLOW_W = Z_W / 2;
  localparam int unsigned ZHIGH_W = Z_W - ZLOW_W;

  function automatic z_part_t z_minus(z_part_t z, z_part_t p);
    logic [ZLOW_W:0] low;
    logic [ZHIGH_W-1:0] high_borrow;
    logic [ZHIGH_W-1:0] high_clear;
    low = {1'b0, z[ZLOW_W-1:0]} - {1'b0, p[ZLOW_W-1:0]};
    high_borrow = z[Z_W-1:ZLOW_W] + ~p[Z_W-1:ZLOW_W];
    high_clear = z[Z_W-1:ZLOW_W] + ~p[Z_W-1:ZLOW_W] + 1'b1;
    return {low[ZLOW_W] ? high_borrow : high_clear, low[ZLOW_W-1:0]};
  endfunction

  function automatic z_part_t round_term(logic [SHIFT_W-1:0] shift);
    return z_part_t'(1) <<< (SCALE_EXP - 1 - 32'(shift));
  endfunction

  // W rows are formed in stages 1, 4, 7 and 10.
  always_comb begin
    row_done = en[4] ? 2'd1 : en[7] ? 2'd2 : 2'd3;
    for (int unsigned a = 0; a < NUM_ANT; a++) begin
      if (en[1]) begin
        w_next[a].re = on_q[0] ? shift_sat((z_part_t'(hm_re_q[0][a]) <<< W_FRAC) +
                                           round_term(shift_q[0]), shift_q[0]) : '0;
        w_next[a].im = on_q[0] ? shift_sat(
            -(z_part_t'(hm_im_q[0][a]) <<< W_FRAC) + round_term(shift_q[0]), shift_q[0]) : '0;
      end else begin
        w_next[a].re = on_q[row_done] ? shift_sat(z_re_q[row_done][a], shift_q[row_done]) : '0;
        w_next[a].im = on_q[row_done] ? shift_sat(z_im_q[row_done][a], shift_q[row_done]) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en[1]) begin
      for (int unsigned k = 1; k < MAX_LAYERS; k++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          z_re_q[k][a] <= (z_part_t'(hm_re_q[k][a]) <<< W_FRAC) + round_term(shift_q[k]);
          z_im_q[k][a] <= round_term(shift_q[k]) - (z_part_t'(hm_im_q[k][a]) <<< W_FRAC);
        end
      end
    end
    // Products of the row just formed with the rows below it, each complex
    // product summed in one tree
    for (int unsigned done = 0; done < BANK; done++) begin
      if (en[1+3*done]) begin
        w_q[done] <= w_next;
        bank_w_q  <= w_next;
        for (int unsigned slot = 0; slot < BANK; slot++) begin
          if (done + 1 + slot < MAX_LAYERS) begin
            bank_y_re_q[slot] <= y_re_q[upper_id(done, done+1+slot)];
            bank_y_im_q[slot] <= y_im_q[upper_id(done, done+1+slot)];
          end
        end
      end
    end
    if (en[STAGES-1]) begin
      w_q[MAX_LAYERS-1] <= w_next;
    end
    if (en[2] || en[5] || en[8]) begin
      for (int unsigned slot = 0; slot < BANK; slot++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          prod_re_q[slot][a] <= (P_W + 1)'(bank_y_re_q[slot]) * (P_W + 1)'(bank_w_q[a].re)
              + (P_W + 1)'(bank_y_im_q[slot]) * (P_W + 1)'(bank_w_q[a].im);
          prod_im_q[slot][a] <= (P_W + 1)'(bank_y_re_q[slot]) * (P_W + 1)'(bank_w_q[a].im)
              - (P_W + 1)'(bank_y_im_q[slot]) * (P_W + 1)'(bank_w_q[a].re);
        end
      end
    end
    for (int unsigned done = 0; done < BANK; done++) begin
      if (en[3+3*done]) begin
        for (int unsigned slot = 0; slot < BANK; slot++) begin
          if (done + 1 + slot < MAX_LAYERS) begin
            for (int unsigned a = 0; a < NUM_ANT; a++) begin
              z_re_q[done+1+slot][a] <= z_minus(z_re_q[done+1+slot][a], Z_W'(prod_re_q[slot][a]));
              z_im_q[done+1+slot][a] <= z_minus(z_im_q[done+1+slot][a], Z_W'(prod_im_q[slot][a]));
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      out_w[k] = w_q[k];
    end
  end

endmodule
