// Assertions on the budget pool, the load bus and slot reservation.
module hsd_dispatch_chk
  import hsd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rotate_dispatch_valid,
    input logic                        dispatch_rotate_ready,
    input rot_out_t                    rotate_dispatch_re,
    input logic      [NUM_ENGINES-1:0] engine_dispatch_ready,
    input logic      [NUM_ENGINES-1:0] dispatch_engine_load_valid,
    input eng_load_t                   dispatch_engine_load,
    input logic                        dispatch_llr_erase_valid,
    input logic                        llr_dispatch_erase_ready,
    input re_tag_t                     dispatch_llr_erase_tag,
    input logic                        egress_dispatch_free,
    input logic      [     POOL_W-1:0] ctrl_dispatch_pool_max,
    input logic                        ctrl_dispatch_pool_load,
    input logic      [     POOL_W-1:0] dispatch_ctrl_pool_free,
    input logic      [     POOL_W-1:0] dispatch_ctrl_pool_lent
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  logic    loading;
  re_cfg_t load_cfg;

  assign loading  = |dispatch_engine_load_valid;
  assign load_cfg = dispatch_engine_load.rot.tag.cfg;

  // POOL
  // The ceiling is the value taken at the last reload, because the register
  // can change one cycle ahead of its reload pulse.
  logic              ceiling_init_q;
  logic [POOL_W-1:0] ceiling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling_init_q <= 1'b1;
      ceiling_q <= '0;
    end else begin
      ceiling_init_q <= 1'b0;
      if (ceiling_init_q || ctrl_dispatch_pool_load) begin
        ceiling_q <= ctrl_dispatch_pool_max;
      end
    end
  end

  a_pool_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n || ceiling_init_q)
      {1'b0, dispatch_ctrl_pool_free} + {1'b0, dispatch_ctrl_pool_lent}
      <= {1'b0, ceiling_q})
  else fail("a_pool_ceiling");

  // LOAD BUS
  a_load_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dispatch_engine_load_valid))
  else fail("a_load_one_hot");

  a_load_to_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dispatch_engine_load_valid & ~engine_dispatch_ready) == '0)
  else fail("a_load_to_ready");

  a_load_not_erased :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading |-> !dispatch_engine_load.rot.tag.erased)
  else fail("a_load_not_erased");

  a_grant_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !load_cfg.unlimited |-> dispatch_engine_load.grant <= nodes_t'(load_cfg.cap))
  else fail("a_grant_cap");

  a_grant_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading |-> dispatch_engine_load.grant >= nodes_t'(load_cfg.layers))
  else fail("a_grant_layers");

  a_grant_unlimited :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && load_cfg.unlimited |-> dispatch_engine_load.grant == NODE_LIMIT)
  else fail("a_grant_unlimited");

  a_cap_eff :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !load_cfg.unlimited |-> dispatch_engine_load.cap_eff <= load_cfg.cap)
  else fail("a_cap_eff");

  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_llr_erase_valid && !llr_dispatch_erase_ready
      |=> dispatch_llr_erase_valid && $stable(
      dispatch_llr_erase_tag
  ))
  else fail("a_erase_held");

  // REORDER SLOTS
  // Slots are freed in slot order, so a pointer stands for egress.
  logic [ROB_SLOTS-1:0] reserved_q;
  logic [   SLOT_W-1:0] free_ptr_q;
  logic [   SLOT_W-1:0] take_slot;
  logic                 taking;

  assign taking    = rotate_dispatch_valid && dispatch_rotate_ready;
  assign take_slot = rotate_dispatch_re.tag.seq[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      free_ptr_q <= '0;
    end else begin
      if (egress_dispatch_free) begin
        reserved_q[free_ptr_q] <= 1'b0;
        free_ptr_q <= free_ptr_q + SLOT_W'(1);
      end
      if (taking) begin
        reserved_q[take_slot] <= 1'b1;
      end
    end
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      taking |-> !reserved_q[take_slot] || (egress_dispatch_free && free_ptr_q == take_slot))
  else fail("a_slot_once");

  a_free_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_dispatch_free |-> reserved_q[free_ptr_q])
  else fail("a_free_reserved");

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rotate_dispatch_valid && !dispatch_rotate_ready
      |=> rotate_dispatch_valid && $stable(
      rotate_dispatch_re
  ))
  else fail("a_input_held");

endmodule

bind hsd_dispatch hsd_dispatch_chk u_hsd_dispatch_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .rotate_dispatch_valid     (rotate_dispatch_valid),
    .dispatch_rotate_ready     (dispatch_rotate_ready),
    .rotate_dispatch_re        (rotate_dispatch_re),
    .engine_dispatch_ready     (engine_dispatch_ready),
    .dispatch_engine_load_valid(dispatch_engine_load_valid),
    .dispatch_engine_load      (dispatch_engine_load),
    .dispatch_llr_erase_valid  (dispatch_llr_erase_valid),
    .llr_dispatch_erase_ready  (llr_dispatch_erase_ready),
    .dispatch_llr_erase_tag    (dispatch_llr_erase_tag),
    .egress_dispatch_free      (egress_dispatch_free),
    .ctrl_dispatch_pool_max    (ctrl_dispatch_pool_max),
    .ctrl_dispatch_pool_load   (ctrl_dispatch_pool_load),
    .dispatch_ctrl_pool_free   (dispatch_ctrl_pool_free),
    .dispatch_ctrl_pool_lent   (dispatch_ctrl_pool_lent)
);
