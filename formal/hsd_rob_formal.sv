// Formal harness of the reorder buffer with one tracked slot.
module hsd_rob_formal
  import hsd_pkg::*;
(
    input logic                  clk,
    input logic     [SLOT_W-1:0] pick_slot,
    input logic                  llr_rob_valid,
    input rob_rec_t              llr_rob_rec,
    input logic                  egress_rob_rd_en,
    input logic     [SLOT_W-1:0] egress_rob_rd_slot,
    input logic                  egress_rob_free,
    input logic     [SLOT_W-1:0] egress_rob_free_slot
);

  localparam int unsigned META_W = 128;
  localparam int unsigned ADDR_W = SLOT_W - 1;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic     rob_egress_rd_valid;
  logic     rob_egress_rd_retry;
  rob_rec_t rob_egress_rd_data;

  hsd_rob u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .llr_rob_valid       (llr_rob_valid),
      .llr_rob_rec         (llr_rob_rec),
      .egress_rob_rd_en    (egress_rob_rd_en),
      .egress_rob_rd_slot  (egress_rob_rd_slot),
      .rob_egress_rd_valid (rob_egress_rd_valid),
      .rob_egress_rd_retry (rob_egress_rd_retry),
      .rob_egress_rd_data  (rob_egress_rd_data),
      .egress_rob_free     (egress_rob_free),
      .egress_rob_free_slot(egress_rob_free_slot)
  );

  // ENVIRONMENT
  // Writes go to free slots only, and never meet a free of the same slot.
  // The LLR unit writes the zero bits of the status beat as zero.
  always_comb begin
    if (rst_n) begin
      assume (!llr_rob_valid || llr_rob_rec.stat.zero == '0);
      assume (!llr_rob_valid || !u_dut.slot_valid_q[llr_rob_rec.slot]);
      assume (!(llr_rob_valid && egress_rob_free && llr_rob_rec.slot == egress_rob_free_slot));
    end
  end

  // TRACKED SLOT
  // The slot is picked in the reset cycle and then held.
  logic [SLOT_W-1:0] slot;
  logic held_q;
  rob_rec_t record_q;
  logic write_hit;
  logic free_hit;
  logic read_hit;
  logic bank_clash;

  assign write_hit = llr_rob_valid && llr_rob_rec.slot == slot;
  assign free_hit = egress_rob_free && egress_rob_free_slot == slot;
  assign read_hit = egress_rob_rd_en && egress_rob_rd_slot == slot;
  assign bank_clash = egress_rob_rd_en && llr_rob_valid
                      && llr_rob_rec.slot[0] == egress_rob_rd_slot[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= pick_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (write_hit) begin
      held_q <= 1'b1;
    end else if (free_hit) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_hit) begin
      record_q <= llr_rob_rec;
    end
  end

  // Stored words of the tracked slot
  logic [ADDR_W-1:0] slot_addr;
  logic [MAX_BITS*LLR_W-1:0] stored_llr;
  logic [META_W-1:0] stored_meta;
  logic [META_W-1:0] record_meta;
  logic slot_ram_write;

  assign slot_addr = slot[SLOT_W-1:1];
  assign stored_llr = slot[0] ? u_dut.g_bank[1].u_llr_ram.g_model.mem[slot_addr]
                              : u_dut.g_bank[0].u_llr_ram.g_model.mem[slot_addr];
  assign stored_meta = slot[0] ? u_dut.g_bank[1].u_meta_ram.g_model.mem[slot_addr]
                               : u_dut.g_bank[0].u_meta_ram.g_model.mem[slot_addr];
  // The status RAM leaves out the zero bits at the top of the beat
  assign record_meta = META_W'({
    record_q.nbytes,
    record_q.last_in_alloc,
    record_q.stat_en,
    record_q.stat[$bits(stat_beat_t)-$bits(record_q.stat.zero)-1:0]
  });
  assign slot_ram_write = slot[0]
      ? u_dut.g_bank[1].bank_write && u_dut.g_bank[1].bank_addr == slot_addr
      : u_dut.g_bank[0].bank_write && u_dut.g_bank[0].bank_addr == slot_addr;

  // Requests of the previous cycle
  logic read_q;
  logic read_hit_q;
  logic held_at_read_q;
  logic clash_q;
  logic [SLOT_W-1:0] read_slot_q;

  always_ff @(posedge clk) begin
    read_q <= rst_n && egress_rob_rd_en;
    read_hit_q <= rst_n && read_hit;
    held_at_read_q <= held_q;
    clash_q <= bank_clash;
    read_slot_q <= egress_rob_rd_slot;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_owner : assert (u_dut.slot_valid_q[slot] == held_q);
      a_no_overwrite : assert (!slot_ram_write || (write_hit && !held_q));
      a_answer_asked : assert (!(rob_egress_rd_valid || rob_egress_rd_retry) || read_q);
      a_one_answer : assert (!(rob_egress_rd_valid && rob_egress_rd_retry));
      a_answer_slot : assert (!rob_egress_rd_valid || rob_egress_rd_data.slot == read_slot_q);
      a_read_valid : assert (!(rob_egress_rd_valid && read_hit_q) || held_at_read_q);
      a_read_data : assert (!(rob_egress_rd_valid && read_hit_q) || rob_egress_rd_data == record_q);
      a_read_served : assert (!(read_hit_q && held_at_read_q && !clash_q) || rob_egress_rd_valid);
      a_read_valid_slot : assert (!(read_hit_q && !held_at_read_q) || rob_egress_rd_retry);
      a_write_wins_bank : assert (!(read_q && clash_q) || rob_egress_rd_retry);
    end
  end

  // The induction needs the stored words of the tracked slot
  always_comb begin
    if (rst_n) begin
      h_word_kept :
      assert (!held_q || (record_q.slot == slot && stored_llr == record_q.llr
                          && stored_meta == record_meta && record_q.stat.zero == '0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_read_served : cover (rob_egress_rd_valid && read_hit_q);
      c_write_wins : cover (rob_egress_rd_retry && read_hit_q && held_at_read_q && clash_q);
      c_read_and_free : cover (read_hit && free_hit && held_q);
      c_slot_reused : cover (write_hit && rob_egress_rd_valid && read_hit_q);
    end
  end

endmodule
