// Ownership assertions for the R store.
module hsd_rstore_chk
  import hsd_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         qr_rstore_valid,
    input logic                         rstore_qr_ready,
    input rentry_t                      qr_rstore_entry,
    input logic                         dispatch_rstore_rd_en,
    input logic    [         GRP_W-1:0] dispatch_rstore_rd_grp,
    input logic                         dispatch_rstore_release,
    input logic    [         GRP_W-1:0] dispatch_rstore_release_grp,
    input logic    [RSTORE_ENTRIES-1:0] held_q
);

  logic write_fire;
  logic lower_zero;

  assign write_fire = qr_rstore_valid && rstore_qr_ready;

  always_comb begin
    lower_zero = 1'b1;
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      if (qr_rstore_entry.r[k][k].im != '0) begin
        lower_zero = 1'b0;
      end
      for (int unsigned j = 0; j < k; j++) begin
        if (qr_rstore_entry.r[k][j] != '0) begin
          lower_zero = 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1);

  // HANDSHAKE
  entry_held_until_ready :
  assert property (qr_rstore_valid && !rstore_qr_ready |=> qr_rstore_valid && $stable(
      qr_rstore_entry
  ));

  // Checked outside the disable so that reset itself is covered.
  nothing_accepted_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !rstore_qr_ready);

  // The store keeps only the upper triangle and the real diagonal.
  entry_upper_triangular :
  assert property (qr_rstore_valid |-> lower_zero);

  // OWNERSHIP
  no_write_to_held :
  assert property (write_fire |-> !held_q[qr_rstore_entry.grp]);

  no_release_of_free :
  assert property (dispatch_rstore_release |-> held_q[dispatch_rstore_release_grp]);

  no_read_of_free :
  assert property (dispatch_rstore_rd_en |-> held_q[dispatch_rstore_rd_grp]);

  written_entry_held :
  assert property (write_fire |=> held_q[$past(qr_rstore_entry.grp)]);

  all_held_cover :
  cover property (held_q == '1);

  write_blocked_cover :
  cover property (qr_rstore_valid && held_q[qr_rstore_entry.grp]);

  write_and_release_cover :
  cover property (write_fire && dispatch_rstore_release);

endmodule

bind hsd_rstore hsd_rstore_chk u_rstore_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .qr_rstore_valid            (qr_rstore_valid),
    .rstore_qr_ready            (rstore_qr_ready),
    .qr_rstore_entry            (qr_rstore_entry),
    .dispatch_rstore_rd_en      (dispatch_rstore_rd_en),
    .dispatch_rstore_rd_grp     (dispatch_rstore_rd_grp),
    .dispatch_rstore_release    (dispatch_rstore_release),
    .dispatch_rstore_release_grp(dispatch_rstore_release_grp),
    .held_q                     (held_q)
);
