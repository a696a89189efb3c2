// One row of the order tree per step: R, the pilot's forward substitution and the Schur complement.
module hsd_qr_node
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
#(
    parameter int unsigned SLOTS = 3,  // columns left after the row
    localparam int unsigned SLOT_N = (SLOTS > 0) ? SLOTS : 1,
    localparam int unsigned PAIR_N = (SLOTS > 1) ? SLOTS * (SLOTS - 1) / 2 : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    adv,
    input  logic                    in_valid,   // a node at its first step
    input  acc_t                    d,          // Schur diagonal of the node's column
    /* verilator lint_off UNUSEDSIGNAL */
    // A node with no columns left reads no off-diagonal operands or state.
    // At the scaling step
    input  acc_cplx_t [ SLOT_N-1:0] n_op,
    input  vu_cplx_t                v_op,
    // At the update step
    input  acc_t      [ SLOT_N-1:0] s_in,
    // A step later
    input  acc_cplx_t [ PAIR_N-1:0] a_in,
    input  vu_cplx_t  [ SLOT_N-1:0] v_in,
    /* verilator lint_on UNUSEDSIGNAL */
    // Row, from the row step on
    output r_cplx_t   [ SLOT_N-1:0] row_r,
    output u_cplx_t                 row_u,
    output logic      [ ROOT_W-1:0] row_rdiag,
    output logic                    row_zd,
    output logic      [RECIP_W-1:0] row_recip,  // exact M
    output logic      [SHIFT_W-1:0] row_shift,  // 18 minus the bit length of the diagonal
    output thr_t                    row_thr,    // slice thresholds of the diagonal
    // Schur complement left, s after the update step, a and v one and two steps later
    output acc_t      [ SLOT_N-1:0] s_out,
    output acc_cplx_t [ PAIR_N-1:0] a_out,
    output vu_cplx_t  [ SLOT_N-1:0] v_out
);

  localparam int unsigned LAST = MR_V_STEP;
  localparam int unsigned EST_STEP = MR_SCALE_STEP + 1;  // reciprocal estimate ready
  localparam int unsigned ROOT_STEP = 8;  // root ready
  localparam int unsigned ROUND_STEP = MR_ROW_STEP - 1;
  localparam int unsigned UPROD_W = R_W + U_W;
  localparam int unsigned UHALF_W = U_W / 2;  // low half of u, taken as unsigned
  localparam int unsigned UPART_W = R_W + UHALF_W + 1;  // R times one half of u
  localparam int unsigned UHIGH_W = USCALED_W - ULOW_W + RECIP_W + 1;
  localparam int unsigned VLOW_W = VU_W / 2;  // v bits settled in the update step
  localparam int unsigned VHIGH_W = VU_W - VLOW_W;
  localparam int unsigned VPHIGH_W = UPROD_W - VLOW_W;

  function automatic int unsigned pair_of(int unsigned i, int unsigned j);
    return i * (2 * SLOTS - i - 1) / 2 + j - i - 1;
  endfunction

  // VALID CHAIN
  logic [LAST:1] valid_q;
  logic [LAST:0] en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (adv) begin
      valid_q <= {valid_q[LAST-1:1], in_valid};
    end
  end

  assign en = {valid_q, in_valid} & {(LAST + 1) {adv}};

  // NORMALIZATION
  logic [DN_W-1:0] dn_q;
  logic [SHIFT_W-1:0] shift_q[1:ROUND_STEP];
  logic zero_q[1:ROUND_STEP];

  always_ff @(posedge clk) begin
    if (en[0]) begin
      dn_q       <= norm_value(d);
      shift_q[1] <= norm_shift(d);
      zero_q[1]  <= d < $signed(ACC_W'(ZERO_MIN));
    end
    for (int unsigned s = 1; s < ROUND_STEP; s++) begin
      if (en[s]) begin
        shift_q[s+1] <= shift_q[s];
        zero_q[s+1]  <= zero_q[s];
      end
    end
  end

  // DIAGONAL ROOT AND RECIPROCAL
  logic [ROOT_W-1:0] rdiag;
  logic [RECIP_W-1:0] recip_est;
  logic recip_up;
  logic recip_down;
  logic [ROOT_W-1:0] rdiag_q[ROOT_STEP+1:ROUND_STEP];
  logic [RECIP_W-1:0] recip_q[EST_STEP+1:ROUND_STEP];

  hsd_qr_diag #(
      .DN_W   (DN_W),
      .SHIFT_W(SHIFT_W)
  ) u_diag (
      .clk       (clk),
      .rst_n     (rst_n),
      .adv       (adv),
      .in_valid  (en[1]),
      .dn        (dn_q),
      .shift     (shift_q[1]),
      .rdiag     (rdiag),
      .recip_est (recip_est),
      .recip_up  (recip_up),
      .recip_down(recip_down)
  );

  // The diagonal unit takes a node every step, so its results are held here.
  always_ff @(posedge clk) begin
    if (en[ROOT_STEP]) begin
      rdiag_q[ROOT_STEP+1] <= rdiag;
    end
    for (int unsigned s = ROOT_STEP + 1; s < ROUND_STEP; s++) begin
      if (en[s]) begin
        rdiag_q[s+1] <= rdiag_q[s];
      end
    end
    if (en[EST_STEP]) begin
      recip_q[EST_STEP+1] <= recip_est;
    end
    for (int unsigned s = EST_STEP + 1; s < ROUND_STEP; s++) begin
      if (en[s]) begin
        recip_q[s+1] <= recip_q[s];
      end
    end
  end

  // SCALING OPERANDS
  // The operands and the estimate are held a step before the products,
  // because the diagonal unit takes a new node every step.
  uscaled_t nu_q[2];
  uscaled_t nu_hold_q[2][EST_STEP+1:ROUND_STEP];
  logic signed [UHIGH_W-1:0] u_high_q[2];
  logic [ULOW_W+RECIP_W-1:0] u_low_q[2];
  logic [RECIP_W-1:0] recip_u_q;  // the estimate again, for the products with u

  // The copy for u is loaded in every step rather than by the node's own
  // enable, so that it stays a register of its own and halves the fan-out
  // of the estimate into the products.
  always_ff @(posedge clk) begin
    if (adv) begin
      recip_u_q <= recip_est;
    end
  end

  always_ff @(posedge clk) begin
    if (en[MR_SCALE_STEP]) begin
      nu_q[0] <= clamp_shift_u(v_op.re, shift_q[MR_SCALE_STEP]);
      nu_q[1] <= clamp_shift_u(v_op.im, shift_q[MR_SCALE_STEP]);
    end
    if (en[EST_STEP]) begin
      nu_hold_q[0][EST_STEP+1] <= nu_q[0];
      nu_hold_q[1][EST_STEP+1] <= nu_q[1];
    end
    for (int unsigned s = EST_STEP + 1; s < ROUND_STEP; s++) begin
      if (en[s]) begin
        nu_hold_q[0][s+1] <= nu_hold_q[0][s];
        nu_hold_q[1][s+1] <= nu_hold_q[1][s];
      end
    end
    if (en[EST_STEP+1]) begin
      for (int unsigned part = 0; part < 2; part++) begin
        u_high_q[part] <= UHIGH_W'($signed(
            nu_hold_q[part][EST_STEP+1][USCALED_W-1:ULOW_W]
        ) * $signed(
            {1'b0, recip_u_q}
        ));
        u_low_q[part] <= (ULOW_W + RECIP_W)'(nu_hold_q[part][EST_STEP+1][ULOW_W-1:0])
            * (ULOW_W + RECIP_W)'(recip_u_q);
      end
    end
  end

  // ROW
  logic keep;

  assign keep = !zero_q[ROUND_STEP];

  always_ff @(posedge clk) begin
    if (en[ROUND_STEP]) begin
      row_u.re <= keep ? scale_round_u(
          u_high_q[0], u_low_q[0], nu_hold_q[0][ROUND_STEP], recip_up, recip_down
      ) : '0;
      row_u.im <= keep ? scale_round_u(
          u_high_q[1], u_low_q[1], nu_hold_q[1][ROUND_STEP], recip_up, recip_down
      ) : '0;
      row_rdiag <= keep ? rdiag_q[ROUND_STEP] : '0;
      row_zd <= !keep;
      row_recip <= keep ? recip_q[ROUND_STEP] + RECIP_W'(recip_up) - RECIP_W'(recip_down) : '0;
      row_shift <= shift_q[ROUND_STEP];
      row_thr <= multiples(keep ? rdiag_q[ROUND_STEP] : '0);
    end
  end

  // OFF-DIAGONAL ENTRIES AND SCHUR COMPLEMENT
  if (SLOTS > 0) begin : g_cols
    scaled_t ns_q[SLOTS][2];
    scaled_t ns_hold_q[SLOTS][2][EST_STEP+1:ROUND_STEP];
    logic signed [PROD_W-1:0] r_high_q[SLOTS][2];
    logic [2*LOW_W-1:0] r_low_q[SLOTS][2];
    logic signed [PROD_W-1:0] sq_q[SLOTS][2];
    r_cplx_t [SLOTS-1:0] rop_q;  // the row again, for the products a step later
    u_cplx_t uop_q;
    logic signed [UPART_W-1:0] vph_q[SLOTS][4];  // R times the high half of u
    logic signed [UPART_W-1:0] vpl_q[SLOTS][4];  // R times the low half
    logic [VLOW_W+2:0] vlow_term[SLOTS][4];  // each product below bit VLOW_W
    logic signed [VLOW_W+2:0] vlow_q[SLOTS][2];  // low bits of v and their carry
    logic signed [VHIGH_W-1:0] vin_high_q[SLOTS][2];
    logic signed [VPHIGH_W-1:0] vprod_high_q[SLOTS][4];
    logic [VHIGH_W-1:0] vhigh[SLOTS][2];

    always_ff @(posedge clk) begin
      if (en[MR_SCALE_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          ns_q[c][0] <= clamp_shift(n_op[c].re, shift_q[MR_SCALE_STEP]);
          ns_q[c][1] <= clamp_shift(n_op[c].im, shift_q[MR_SCALE_STEP]);
        end
      end
      if (en[EST_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          ns_hold_q[c][0][EST_STEP+1] <= ns_q[c][0];
          ns_hold_q[c][1][EST_STEP+1] <= ns_q[c][1];
        end
      end
      for (int unsigned s = EST_STEP + 1; s < ROUND_STEP; s++) begin
        if (en[s]) begin
          for (int unsigned c = 0; c < SLOTS; c++) begin
            ns_hold_q[c][0][s+1] <= ns_hold_q[c][0][s];
            ns_hold_q[c][1][s+1] <= ns_hold_q[c][1][s];
          end
        end
      end
      if (en[EST_STEP+1]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          for (int unsigned part = 0; part < 2; part++) begin
            r_high_q[c][part] <= PROD_W'($signed(
                ns_hold_q[c][part][EST_STEP+1][SCALED_W-1:LOW_W]
            ) * $signed(
                {1'b0, recip_q[EST_STEP+1]}
            ));
            r_low_q[c][part] <= (2 * LOW_W)'(ns_hold_q[c][part][EST_STEP+1][LOW_W-1:0])
                * (2 * LOW_W)'(recip_q[EST_STEP+1]);
          end
        end
      end
      if (en[ROUND_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          row_r[c].re <= keep ? scale_round(
              r_high_q[c][0], r_low_q[c][0], ns_hold_q[c][0][ROUND_STEP], recip_up, recip_down
          ) : '0;
          row_r[c].im <= keep ? scale_round(
              r_high_q[c][1], r_low_q[c][1], ns_hold_q[c][1][ROUND_STEP], recip_up, recip_down
          ) : '0;
        end
      end
    end

    // The row's entries and u are taken off the columns left, as for the
    // Gram pairs: conj(R[c]) R[c] and conj(R[c]) u. Only the squares are
    // formed from the row register itself. The other products take a copy
    // a step later, which keeps the row's fan-out off them. The products
    // with u are formed for each half of u and added in the update. The v
    // update is split at its middle bit over two steps, because one carry
    // chain of 52 bits through three terms leaves too little of the period.
    always_comb begin
      for (int unsigned c = 0; c < SLOTS; c++) begin
        vhigh[c][0] = vin_high_q[c][0] - VHIGH_W'(vprod_high_q[c][0])
            - VHIGH_W'(vprod_high_q[c][1]) + VHIGH_W'($signed(vlow_q[c][0][VLOW_W+2:VLOW_W]));
        vhigh[c][1] = vin_high_q[c][1] - VHIGH_W'(vprod_high_q[c][2])
            + VHIGH_W'(vprod_high_q[c][3]) + VHIGH_W'($signed(vlow_q[c][1][VLOW_W+2:VLOW_W]));
        for (int unsigned k = 0; k < 4; k++) begin
          vlow_term[c][k] = (VLOW_W + 3)'({vph_q[c][k][VLOW_W-UHALF_W-1:0], UHALF_W'(0)})
              + (VLOW_W + 3)'(vpl_q[c][k][VLOW_W-1:0]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en[MR_ROW_STEP]) begin
        rop_q <= row_r;
        uop_q <= row_u;
        for (int unsigned c = 0; c < SLOTS; c++) begin
          sq_q[c][0] <= row_r[c].re * row_r[c].re;
          sq_q[c][1] <= row_r[c].im * row_r[c].im;
        end
      end
      if (en[MR_UPDATE_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          s_out[c] <= s_in[c] - ACC_W'(sq_q[c][0]) - ACC_W'(sq_q[c][1]);
          vph_q[c][0] <= UPART_W'(rop_q[c].re) * UPART_W'($signed(uop_q.re[U_W-1:UHALF_W]));
          vph_q[c][1] <= UPART_W'(rop_q[c].im) * UPART_W'($signed(uop_q.im[U_W-1:UHALF_W]));
          vph_q[c][2] <= UPART_W'(rop_q[c].re) * UPART_W'($signed(uop_q.im[U_W-1:UHALF_W]));
          vph_q[c][3] <= UPART_W'(rop_q[c].im) * UPART_W'($signed(uop_q.re[U_W-1:UHALF_W]));
          vpl_q[c][0] <= UPART_W'(rop_q[c].re) * UPART_W'($signed({1'b0, uop_q.re[UHALF_W-1:0]}));
          vpl_q[c][1] <= UPART_W'(rop_q[c].im) * UPART_W'($signed({1'b0, uop_q.im[UHALF_W-1:0]}));
          vpl_q[c][2] <= UPART_W'(rop_q[c].re) * UPART_W'($signed({1'b0, uop_q.im[UHALF_W-1:0]}));
          vpl_q[c][3] <= UPART_W'(rop_q[c].im) * UPART_W'($signed({1'b0, uop_q.re[UHALF_W-1:0]}));
        end
      end
      if (en[MR_A_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          vlow_q[c][0] <= (VLOW_W + 3)'(v_in[c].re[VLOW_W-1:0]) - vlow_term[c][0] - vlow_term[c][1];
          vlow_q[c][1] <= (VLOW_W + 3)'(v_in[c].im[VLOW_W-1:0]) - vlow_term[c][2] + vlow_term[c][3];
          vin_high_q[c][0] <= v_in[c].re[VU_W-1:VLOW_W];
          vin_high_q[c][1] <= v_in[c].im[VU_W-1:VLOW_W];
          for (int unsigned k = 0; k < 4; k++) begin
            vprod_high_q[c][k] <= VPHIGH_W'($signed(vph_q[c][k][UPART_W-1:VLOW_W-UHALF_W])) +
                VPHIGH_W'($signed(vpl_q[c][k][UPART_W-1:VLOW_W]));
          end
        end
      end
      if (en[MR_V_STEP]) begin
        for (int unsigned c = 0; c < SLOTS; c++) begin
          v_out[c].re <= {vhigh[c][0], vlow_q[c][0][VLOW_W-1:0]};
          v_out[c].im <= {vhigh[c][1], vlow_q[c][1][VLOW_W-1:0]};
        end
      end
    end

    if (SLOTS > 1) begin : g_pairs
      logic signed [PROD_W-1:0] pair_q[PAIR_N][4];

      always_ff @(posedge clk) begin
        if (en[MR_UPDATE_STEP]) begin
          for (int unsigned i = 0; i < SLOTS; i++) begin
            for (int unsigned j = i + 1; j < SLOTS; j++) begin
              pair_q[pair_of(i, j)][0] <= rop_q[i].re * rop_q[j].re;
              pair_q[pair_of(i, j)][1] <= rop_q[i].im * rop_q[j].im;
              pair_q[pair_of(i, j)][2] <= rop_q[i].re * rop_q[j].im;
              pair_q[pair_of(i, j)][3] <= rop_q[i].im * rop_q[j].re;
            end
          end
        end
        if (en[MR_A_STEP]) begin
          for (int unsigned p = 0; p < PAIR_N; p++) begin
            a_out[p].re <= a_in[p].re - ACC_W'(pair_q[p][0]) - ACC_W'(pair_q[p][1]);
            a_out[p].im <= a_in[p].im - ACC_W'(pair_q[p][2]) + ACC_W'(pair_q[p][3]);
          end
        end
      end
    end else begin : g_no_pairs
      assign a_out = '0;
    end
  end else begin : g_no_cols
    assign row_r = '0;
    assign s_out = '0;
    assign v_out = '0;
    assign a_out = '0;
  end

endmodule
