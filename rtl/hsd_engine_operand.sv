// Stage-1 operands of a context's next turn: the row of R and the symbols that the list pipeline needs.
module hsd_engine_operand
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    localparam int unsigned TERMS = MAX_LAYERS - 1,
    localparam int unsigned OFF_TERMS = MAX_LAYERS * (MAX_LAYERS - 1) / 2
) (
    input logic clk,

    // The context's state as its next turn will see it
    input logic                                  engine_operand_setup,
    input logic                                  engine_operand_soft,
    input ctx_pos_t                              engine_operand_pos,
    input logic     [           2:0]             engine_operand_layers,
    input logic     [           3:0]             engine_operand_qm,
    input yh_cplx_t [MAX_LAYERS-1:0]             engine_operand_yh,
    input logic     [MAX_LAYERS-1:0][DIAG_W-1:0] engine_operand_diag,
    input r_cplx_t  [ OFF_TERMS-1:0]             engine_operand_off,

    // Stage 1
    output yh_cplx_t              operand_engine_yh_s1,
    output r_cplx_t  [ TERMS-1:0] operand_engine_term_r_s1,
    output amp_t     [ TERMS-1:0] operand_engine_term_t_s1,
    output amp_t     [ TERMS-1:0] operand_engine_term_u_s1,
    output logic     [DIAG_W-1:0] operand_engine_diag_s1
);

  // Only the fields that choose the level and its symbols are read
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_pos_t pos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job, spec;
  logic [LEVEL_W-1:0] target;
  r_cplx_t [TERMS-1:0] term_r;
  amp_t [TERMS-1:0] term_t, term_u;

  assign pos = engine_operand_pos;

  // The same choice of level as stage 1 makes
  always_comb begin
    job = 1'b0;
    spec = 1'b0;
    target = '0;
    if (engine_operand_setup) begin
      job = 1'b1;
      target = engine_operand_soft ? soft_setup_level(pos.step, engine_operand_layers) :
          setup_level(pos.step, engine_operand_layers);
    end else if (pos.level != '0 && !pos.none) begin
      job = 1'b1;
      spec = 1'b1;
      target = pos.level - 1'b1;
    end else if (pos.level == '0 && !pos.started && !engine_operand_soft) begin
      job = 1'b1;
      target = LEVEL_W'(1);
    end
  end

  // Below a pending symbol it stands in the path. Terms outside the row's
  // span get zero amplitudes.
  always_comb begin
    for (int j = 1; j < int'(MAX_LAYERS); j++) begin
      index_t index_i, index_q;
      logic spec_term;
      spec_term = spec && j == int'(pos.level);
      index_i = spec_term ? pos.pend_i : pos.path_i[j];
      index_q = spec_term ? pos.pend_q : pos.path_q[j];
      term_r[j-1] = '0;
      term_t[j-1] = '0;
      term_u[j-1] = '0;
      if (j > int'(target) && j < int'(engine_operand_layers)) begin
        for (int n = 0; n < int'(OFF_TERMS); n++) begin
          if (n == off_index(int'(target), j)) term_r[j-1] = engine_operand_off[n];
        end
        term_t[j-1] = amp_of_index(index_i, engine_operand_qm);
        term_u[j-1] = amp_of_index(index_q, engine_operand_qm);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job) begin
      operand_engine_yh_s1 <= engine_operand_yh[target];
      operand_engine_term_r_s1 <= term_r;
      operand_engine_term_t_s1 <= term_t;
      operand_engine_term_u_s1 <= term_u;
      operand_engine_diag_s1 <= engine_operand_diag[target];
    end
  end

endmodule
