// Handshake, group-queue and a priori cost assertions for rotation.
module hsd_rotate_chk
  import hsd_pkg::*;
#(
    parameter int unsigned GROUP_DEPTH = 4,
    parameter int unsigned ST_PATH = 4,
    parameter int unsigned ST_OUT = 15,
    localparam int unsigned PTR_W = $clog2(GROUP_DEPTH)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ingest_rotate_valid,
    input logic               rotate_ingest_ready,
    input rx_re_t             ingest_rotate_re,
    input logic               qr_rotate_valid,
    input logic               rotate_qr_ready,
    input qr_out_t            qr_rotate_group,
    input logic               rotate_dispatch_valid,
    input logic               dispatch_rotate_ready,
    input rot_out_t           rotate_dispatch_re,
    input logic               la_rotate_valid,
    input logic               rotate_la_ready,
    input la_path_t           la_rotate_path,
    input logic [ST_OUT:0]    valid_q,
    input re_tag_t            path_tag,
    input logic               path_wait,
    input logic               re_needs_grp,
    input logic     [PTR_W:0] grp_wr_ptr_q,
    input logic     [PTR_W:0] grp_use_ptr_q,
    input logic     [PTR_W:0] grp_rd_ptr_q,
    input logic               grp_release
);

  logic ingest_fire;
  logic qr_fire;
  logic [PTR_W:0] held;
  logic [PTR_W:0] in_use;
  logic [GRP_W-1:0] grp_id_q[GROUP_DEPTH];
  logic [2:0] grp_layers_q[GROUP_DEPTH];
  logic [GRP_W-1:0] use_grp_id;
  logic [2:0] use_grp_layers;
  logic out_apr_active;
  logic [MAX_BITS-1:0] out_bit_used;
  logic [MAX_BITS-1:0] out_cost_nonzero;
  logic out_ready;
  logic path_fire;
  logic path_needed;
  logic path_legal;
  logic [15:0] path_takes_q;
  logic [15:0] path_pops_q;

  function automatic logic takes_path(input re_cfg_t cfg);
    return cfg.soft_en && cfg.layers >= 3'd2;
  endfunction

  function automatic logic amp_legal(input amp_t amp, input logic [3:0] qm);
    amp_t limit;
    limit = amp_t'(side_top(qm));
    return amp[0] && amp <= limit && amp >= -limit;
  endfunction

  assign ingest_fire = ingest_rotate_valid && rotate_ingest_ready;
  assign qr_fire = qr_rotate_valid && rotate_qr_ready;
  assign held = grp_wr_ptr_q - grp_rd_ptr_q;
  assign in_use = grp_use_ptr_q - grp_rd_ptr_q;

  // Shadow of the group number and layers of every queue entry
  always_ff @(posedge clk) begin
    if (qr_fire) begin
      grp_id_q[grp_wr_ptr_q[PTR_W-1:0]] <= qr_rotate_group.rent.grp;
      grp_layers_q[grp_wr_ptr_q[PTR_W-1:0]] <= qr_rotate_group.rent.layers;
    end
  end

  assign use_grp_id = grp_id_q[grp_use_ptr_q[PTR_W-1:0]];
  assign use_grp_layers = grp_layers_q[grp_use_ptr_q[PTR_W-1:0]];

  assign out_ready = !rotate_dispatch_valid || dispatch_rotate_ready;

  // Look-ahead paths taken against path REs taken
  assign path_fire = la_rotate_valid && rotate_la_ready;
  assign path_needed = valid_q[ST_PATH] && takes_path(path_tag.cfg);

  always_comb begin
    path_legal = 1'b1;
    for (int unsigned k = 1; k < MAX_LAYERS; k++) begin
      if (k < path_tag.cfg.layers && !amp_legal(la_rotate_path.path[k].i, path_tag.cfg.qm)) begin
        path_legal = 1'b0;
      end
      if (k < path_tag.cfg.layers && !amp_legal(la_rotate_path.path[k].q, path_tag.cfg.qm)) begin
        path_legal = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_takes_q <= '0;
      path_pops_q  <= '0;
    end else begin
      if (ingest_fire && takes_path(ingest_rotate_re.tag.cfg)) begin
        path_takes_q <= path_takes_q + 1'b1;
      end
      if (path_fire) begin
        path_pops_q <= path_pops_q + 1'b1;
      end
    end
  end

  // A priori bytes of the output RE
  assign out_apr_active = rotate_dispatch_re.tag.cfg.soft_en && !rotate_dispatch_re.tag.zapr
      && !rotate_dispatch_re.tag.erased;

  always_comb begin
    for (int unsigned b = 0; b < MAX_BITS; b++) begin
      out_bit_used[b] = b < int'(rotate_dispatch_re.tag.cfg.layers) * int'(rotate_dispatch_re.tag.cfg.qm);
      out_cost_nonzero[b] = rotate_dispatch_re.cost[b] != '0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // HANDSHAKES
  re_held_until_ready :
  assert property (ingest_rotate_valid && !rotate_ingest_ready |=> ingest_rotate_valid && $stable(
      ingest_rotate_re
  ));

  group_held_until_ready :
  assert property (qr_rotate_valid && !rotate_qr_ready |=> qr_rotate_valid && $stable(
      qr_rotate_group
  ));

  out_held_until_ready :
  assert property (rotate_dispatch_valid && !dispatch_rotate_ready |=> rotate_dispatch_valid
                   && $stable(
      rotate_dispatch_re
  ));

  path_held_until_ready :
  assert property (la_rotate_valid && !rotate_la_ready |=> la_rotate_valid && $stable(
      la_rotate_path
  ));

  // Checked outside the disable so that reset itself is covered.
  nothing_accepted_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !rotate_ingest_ready && !rotate_qr_ready
                   && !rotate_dispatch_valid && !rotate_la_ready);

  // LOOK-AHEAD PATH
  path_ready_only_when_needed :
  assert property (rotate_la_ready |-> path_needed);

  path_matches_re :
  assert property (path_fire |-> la_rotate_path.seq == path_tag.seq);

  path_symbols_legal :
  assert property (path_fire && !path_tag.erased |-> path_legal);

  path_hold_stops_front :
  assert property (path_needed && !la_rotate_valid |-> path_wait && !rotate_ingest_ready);

  path_hold_keeps_front :
  assert property (path_wait |=> $stable(valid_q[ST_PATH:0]) && $stable(path_tag));

  path_hold_leaves_bubble :
  assert property (path_wait && out_ready |=> !valid_q[ST_PATH+1]);

  // The stages after the path stage move whenever the output can, held path or not
  stages_ahead_move_on :
  assert property (out_ready |=> valid_q[ST_OUT:ST_PATH+2] == $past(valid_q[ST_OUT-1:ST_PATH+1]));

  stages_ahead_held_by_output :
  assert property (!out_ready |=> $stable(valid_q));

  path_pops_follow_takes :
  assert property (path_pops_q <= path_takes_q && path_takes_q - path_pops_q <= 16'(ST_PATH + 1));

  path_pops_complete :
  assert property (valid_q[ST_PATH:0] == '0 |-> path_takes_q == path_pops_q);

  path_hold_cover :
  cover property (path_wait);

  path_hold_output_cover :
  cover property (path_wait && rotate_dispatch_valid && dispatch_rotate_ready);

  path_hold_ahead_cover :
  cover property (path_wait && out_ready && valid_q[ST_OUT-1:ST_PATH+1] != '0);

  // GROUP MATCH
  re_matches_group :
  assert property (ingest_fire && re_needs_grp |-> ingest_rotate_re.tag.grp == use_grp_id);

  re_layers_match_group :
  assert property (ingest_fire && !ingest_rotate_re.tag.erased
                   |-> ingest_rotate_re.tag.cfg.layers == use_grp_layers);

  re_waits_for_group :
  assert property (ingest_fire && re_needs_grp |-> grp_use_ptr_q != grp_wr_ptr_q);

  // GROUP QUEUE
  queue_bound :
  assert property (held <= (PTR_W + 1)'(GROUP_DEPTH));

  in_use_within_held :
  assert property (in_use <= held);

  no_push_when_full :
  assert property (qr_fire |-> held < (PTR_W + 1)'(GROUP_DEPTH));

  no_release_when_unused :
  assert property (grp_release |-> in_use != '0);

  // A PRIORI COSTS
  no_apr_without_soft :
  assert property (rotate_dispatch_valid && !out_apr_active |-> rotate_dispatch_re.la == '0
                   && rotate_dispatch_re.prefer == '0 && out_cost_nonzero == '0);

  no_cost_past_bits :
  assert property (rotate_dispatch_valid |-> (rotate_dispatch_re.prefer & ~out_bit_used) == '0
                   && (out_cost_nonzero & ~out_bit_used) == '0);

  soft_cost_cover :
  cover property (rotate_dispatch_valid && dispatch_rotate_ready && out_apr_active
                  && out_cost_nonzero != '0);

  queue_full_cover :
  cover property (held == (PTR_W + 1)'(GROUP_DEPTH));

  out_stall_cover :
  cover property (rotate_dispatch_valid && !dispatch_rotate_ready);

  erased_bypass_cover :
  cover property (ingest_fire && !re_needs_grp && grp_use_ptr_q == grp_wr_ptr_q);

endmodule

bind hsd_rotate hsd_rotate_chk #(
    .GROUP_DEPTH(GROUP_DEPTH),
    .ST_PATH    (ST_PATH),
    .ST_OUT     (ST_OUT)
) u_rotate_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ingest_rotate_valid  (ingest_rotate_valid),
    .rotate_ingest_ready  (rotate_ingest_ready),
    .ingest_rotate_re     (ingest_rotate_re),
    .qr_rotate_valid      (qr_rotate_valid),
    .rotate_qr_ready      (rotate_qr_ready),
    .qr_rotate_group      (qr_rotate_group),
    .rotate_dispatch_valid(rotate_dispatch_valid),
    .dispatch_rotate_ready(dispatch_rotate_ready),
    .rotate_dispatch_re   (rotate_dispatch_re),
    .la_rotate_valid      (la_rotate_valid),
    .rotate_la_ready      (rotate_la_ready),
    .la_rotate_path       (la_rotate_path),
    .valid_q              (valid_q),
    .path_tag             (tag_q[ST_PATH]),
    .path_wait            (path_wait),
    .re_needs_grp         (re_needs_grp),
    .grp_wr_ptr_q         (grp_wr_ptr_q),
    .grp_use_ptr_q        (grp_use_ptr_q),
    .grp_rd_ptr_q         (grp_rd_ptr_q),
    .grp_release          (grp_release)
);
