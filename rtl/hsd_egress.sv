// In-order LLR packing and status beats toward the decoder.
module hsd_egress
  import hsd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    egress_rob_rd_en,
    output logic       [SLOT_W-1:0] egress_rob_rd_slot,
    input  logic                    rob_egress_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // A retried slot is simply read again, so only the valid response matters
    input  logic                    rob_egress_rd_retry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rob_rec_t                rob_egress_rd_data,
    output logic                    egress_rob_free,
    output logic       [SLOT_W-1:0] egress_rob_free_slot,
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic       [     127:0] m_axis_llr_tdata,
    output logic       [      15:0] m_axis_llr_tkeep,
    output logic                    m_axis_llr_tlast,
    output logic       [ TAG_W-1:0] m_axis_llr_tuser,
    output logic                    m_axis_stat_tvalid,
    input  logic                    m_axis_stat_tready,
    output stat_beat_t              m_axis_stat_tdata,
    output logic                    m_axis_stat_tlast,
    output logic                    egress_dispatch_free,
    output logic                    egress_ctrl_re_valid,
    output stat_beat_t              egress_ctrl_re_stat,
    output logic                    egress_ctrl_alloc_done,
    output logic       [ TAG_W-1:0] egress_ctrl_alloc_tag,
    output logic       [       4:0] egress_ingest_bytes,
    output logic                    egress_ingest_stall
);

  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BEAT_W = BEAT_BYTES * 8;
  localparam int unsigned REC_BYTES = MAX_BITS;
  localparam int unsigned STAGE_BYTES = BEAT_BYTES + REC_BYTES;  // holds a partial beat and one RE
  localparam int unsigned STAGE_W = STAGE_BYTES * 8;
  localparam int unsigned COUNT_W = $clog2(STAGE_BYTES + 1);
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned REC_PTR_W = $clog2(REC_DEPTH);
  localparam int unsigned LEAVE_DEPTH = 16;
  localparam int unsigned LEAVE_PTR_W = $clog2(LEAVE_DEPTH);
  localparam int unsigned COUNTER_W = 8;  // beat and status counters, compared by difference
  localparam int unsigned WAIT_W = $clog2(FLUSH_WAIT + 1);

  localparam int unsigned COUNTED_W = 64;  // status bits below HARD

  typedef logic [COUNTER_W-1:0] beat_seq_t;

  // An RE whose bytes or status beat may still be in flight
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    beat_seq_t last_beat;
    logic stat_en;
    beat_seq_t stat_beat;
    logic last_in_alloc;
    logic zapr;
    logic [COUNTED_W-1:0] counted;
  } leave_t;

  // ROB READS
  logic               read_pending_q;
  logic [ SLOT_W-1:0] read_ptr_q;
  logic               read_done;
  logic [REC_PTR_W:0] rec_count_q;

  assign read_done = read_pending_q && rob_egress_rd_valid;
  assign egress_rob_rd_en = (32'(rec_count_q) + 32'(read_pending_q)) < REC_DEPTH;
  assign egress_rob_rd_slot = read_done ? read_ptr_q + SLOT_W'(1) : read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_ptr_q <= '0;
    end else begin
      read_pending_q <= egress_rob_rd_en;
      if (read_done) begin
        read_ptr_q <= read_ptr_q + SLOT_W'(1);
      end
    end
  end

  // RECORD FIFO
  // The head always sits in entry 0 and the entries move up on a pop, so the
  // packing logic reads the head without a pointer select.
  rob_rec_t [REC_DEPTH-1:0] rec_mem_q;
  logic     [REC_PTR_W-1:0] rec_wr_index;
  logic                     rec_valid;
  rob_rec_t                 rec_head;
  logic                     append;

  assign rec_valid = (rec_count_q != '0);
  assign rec_head = rec_mem_q[0];
  assign rec_wr_index = REC_PTR_W'(rec_count_q - (REC_PTR_W + 1)'(append));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_count_q <= '0;
    end else begin
      rec_count_q <= rec_count_q + (REC_PTR_W + 1)'(read_done) - (REC_PTR_W + 1)'(append);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REC_DEPTH; entry++) begin
      if (read_done && (rec_wr_index == REC_PTR_W'(entry))) begin
        rec_mem_q[entry] <= rob_egress_rd_data;
      end else if (append && (entry < REC_DEPTH - 1)) begin
        rec_mem_q[entry] <= rec_mem_q[(entry+1)%REC_DEPTH];
      end
    end
  end

  // BEAT STAGING
  logic      [    STAGE_W-1:0] stage_data_q;
  logic      [    COUNT_W-1:0] stage_count_q;
  logic                        stage_closed_q;
  logic      [      TAG_W-1:0] stage_alloc_q;
  logic      [     WAIT_W-1:0] flush_wait_q;

  logic                        llr_open;
  logic                        stage_full;
  logic                        hold_over;
  logic                        hold_over_mid;
  logic                        hold_restart;
  logic      [    COUNT_W-1:0] count_next;
  logic                        alloc_switch;
  logic                        emit;
  logic                        emit_last;
  logic      [    COUNT_W-1:0] count_mid;
  logic                        closed_mid;
  logic                        stat_open;
  logic                        leave_open;
  logic      [REC_BYTES*8-1:0] rec_masked;
  logic      [    STAGE_W-1:0] rec_at_count;
  logic      [    STAGE_W-1:0] rec_at_count_less_beat;
  logic      [    STAGE_W-1:0] data_next;
  beat_seq_t                   beats_formed_q;
  beat_seq_t                   beats_sent_q;
  beat_seq_t                   stats_formed_q;
  beat_seq_t                   stats_sent_q;
  logic      [  LEAVE_PTR_W:0] leave_count_q;

  assign llr_open = !m_axis_llr_tvalid || m_axis_llr_tready;
  assign stat_open = !m_axis_stat_tvalid || m_axis_stat_tready;
  assign stage_full = (stage_count_q >= COUNT_W'(BEAT_BYTES));
  assign hold_over = (flush_wait_q == WAIT_W'(FLUSH_WAIT - 1));

  // A next RE of another allocation without the closing flag still gets a new beat
  assign alloc_switch = rec_valid && (stage_count_q != '0) && (rec_head.stat.alloc != stage_alloc_q);

  assign emit = llr_open && (stage_full || ((stage_count_q != '0)
                                            && (stage_closed_q || hold_over || alloc_switch)));
  assign emit_last = stage_closed_q && (stage_count_q <= COUNT_W'(BEAT_BYTES));

  always_comb begin
    if (!emit) begin
      count_mid = stage_count_q;
    end else if (stage_full) begin
      count_mid = stage_count_q - COUNT_W'(BEAT_BYTES);
    end else begin
      count_mid = '0;
    end
  end

  assign closed_mid = stage_closed_q && !(emit && emit_last);
  assign leave_open = (leave_count_q < (LEAVE_PTR_W + 1)'(LEAVE_DEPTH));

  // A beat left behind by a stalled sink after its hold ran out takes no more bytes
  assign hold_over_mid = hold_over && (count_mid != '0);

  assign append = rec_valid && (count_mid < COUNT_W'(BEAT_BYTES)) && !closed_mid && !hold_over_mid
                  && !((count_mid != '0) && (rec_head.stat.alloc != stage_alloc_q))
                  && (!rec_head.stat_en || stat_open) && leave_open;

  always_comb begin
    for (int byte_index = 0; byte_index < REC_BYTES; byte_index++) begin
      rec_masked[byte_index*8+:8] = (byte_index < int'(rec_head.nbytes))
                                    ? rec_head.llr[byte_index*8+:8] : 8'h00;
    end
  end

  // Both placements are formed ahead so the sink's ready only steers a mux
  assign rec_at_count = STAGE_W'(rec_masked) << (8 * stage_count_q);
  assign rec_at_count_less_beat = STAGE_W'(rec_masked) << (8 * (stage_count_q - COUNT_W'(BEAT_BYTES)));

  always_comb begin
    if (!emit) begin
      data_next = stage_data_q | (append ? rec_at_count : '0);
    end else if (stage_full) begin
      data_next = (stage_data_q >> BEAT_W) | (append ? rec_at_count_less_beat : '0);
    end else begin
      data_next = append ? STAGE_W'(rec_masked) : '0;
    end
  end

  // The hold counts from the first byte of the partial beat at the end of the
  // stage, so it restarts only when an append begins a new beat.
  assign count_next   = count_mid + COUNT_W'(rec_head.nbytes);
  assign hold_restart = append && ((count_mid == '0) || (count_next > COUNT_W'(BEAT_BYTES)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_data_q   <= '0;
      stage_count_q  <= '0;
      stage_closed_q <= 1'b0;
      stage_alloc_q  <= '0;
      flush_wait_q   <= '0;
    end else begin
      stage_data_q   <= data_next;
      stage_count_q  <= append ? count_next : count_mid;
      stage_closed_q <= closed_mid || (append && rec_head.last_in_alloc);
      if (append) begin
        stage_alloc_q <= rec_head.stat.alloc;
      end
      if (hold_restart) begin
        flush_wait_q <= '0;
      end else if (!hold_over) begin
        flush_wait_q <= flush_wait_q + WAIT_W'(1);
      end
    end
  end

  // LLR BEAT
  logic [4:0] llr_bytes_q;

  // Control outputs are reset so that they are known from reset on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_llr_tvalid <= 1'b0;
      m_axis_llr_tlast  <= 1'b0;
    end else begin
      if (llr_open) begin
        m_axis_llr_tvalid <= emit;
      end
      if (emit) begin
        m_axis_llr_tlast <= emit_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      m_axis_llr_tdata <= stage_data_q[BEAT_W-1:0];
      m_axis_llr_tuser <= stage_alloc_q;
      if (stage_full) begin
        m_axis_llr_tkeep <= '1;
        llr_bytes_q <= 5'(BEAT_BYTES);
      end else begin
        m_axis_llr_tkeep <= (16'(1) << stage_count_q) - 16'(1);
        llr_bytes_q <= 5'(stage_count_q);
      end
    end
  end

  // STATUS BEAT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_stat_tvalid <= 1'b0;
      m_axis_stat_tlast  <= 1'b0;
    end else begin
      if (stat_open) begin
        m_axis_stat_tvalid <= append && rec_head.stat_en;
      end
      if (append && rec_head.stat_en) begin
        m_axis_stat_tlast <= rec_head.last_in_alloc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (append && rec_head.stat_en) begin
      m_axis_stat_tdata <= rec_head.stat;
    end
  end

  // SINK COUNTS
  assign egress_ingest_bytes = (m_axis_llr_tvalid && m_axis_llr_tready) ? llr_bytes_q : '0;
  assign egress_ingest_stall = (m_axis_llr_tvalid && !m_axis_llr_tready)
                               || (m_axis_stat_tvalid && !m_axis_stat_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_formed_q <= '0;
      beats_sent_q   <= '0;
      stats_formed_q <= '0;
      stats_sent_q   <= '0;
    end else begin
      beats_formed_q <= beats_formed_q + COUNTER_W'(emit);
      beats_sent_q   <= beats_sent_q + COUNTER_W'(m_axis_llr_tvalid && m_axis_llr_tready);
      stats_formed_q <= stats_formed_q + COUNTER_W'(append && rec_head.stat_en);
      stats_sent_q   <= stats_sent_q + COUNTER_W'(m_axis_stat_tvalid && m_axis_stat_tready);
    end
  end

  // LEAVE QUEUE
  // An RE leaves once the beat with its last byte and its status beat have
  // been taken by the sinks; the slot is freed only then. The queue keeps
  // what allocation control counts, so the hard bits reach it as zero.
  leave_t    [LEAVE_DEPTH-1:0] leave_mem_q;
  logic      [LEAVE_PTR_W-1:0] leave_wr_ptr_q;
  logic      [LEAVE_PTR_W-1:0] leave_rd_ptr_q;
  leave_t                      leave_new;
  leave_t                      leave_head;
  beat_seq_t                   leave_llr_lag;
  beat_seq_t                   leave_stat_lag;
  logic                        leave;
  logic      [    COUNT_W-1:0] last_byte_pos;

  assign last_byte_pos = count_mid + COUNT_W'(rec_head.nbytes) - COUNT_W'(1);

  always_comb begin
    leave_new.slot = rec_head.slot;
    leave_new.last_beat = beats_formed_q + COUNTER_W'(emit) + COUNTER_W'(last_byte_pos >> 4);
    leave_new.stat_en = rec_head.stat_en;
    leave_new.stat_beat = stats_formed_q;
    leave_new.last_in_alloc = rec_head.last_in_alloc;
    leave_new.zapr = rec_head.stat.zapr;
    leave_new.counted = rec_head.stat[COUNTED_W-1:0];
  end

  assign leave_head = leave_mem_q[leave_rd_ptr_q];
  assign leave_llr_lag = beats_sent_q - leave_head.last_beat;
  assign leave_stat_lag = stats_sent_q - leave_head.stat_beat;
  assign leave = (leave_count_q != '0)
                 && (leave_llr_lag != '0) && !leave_llr_lag[COUNTER_W-1]
                 && (!leave_head.stat_en || ((leave_stat_lag != '0) && !leave_stat_lag[COUNTER_W-1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_wr_ptr_q <= '0;
      leave_rd_ptr_q <= '0;
      leave_count_q  <= '0;
    end else begin
      if (append) begin
        leave_wr_ptr_q <= leave_wr_ptr_q + LEAVE_PTR_W'(1);
      end
      if (leave) begin
        leave_rd_ptr_q <= leave_rd_ptr_q + LEAVE_PTR_W'(1);
      end
      leave_count_q <= leave_count_q + (LEAVE_PTR_W + 1)'(append) - (LEAVE_PTR_W + 1)'(leave);
    end
  end

  always_ff @(posedge clk) begin
    if (append) begin
      leave_mem_q[leave_wr_ptr_q] <= leave_new;
    end
  end

  // SLOT FREE AND REPORTS
  stat_beat_t leave_stat;

  assign leave_stat = stat_beat_t'({leave_head.zapr, MAX_BITS'(0), leave_head.counted});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_rob_free <= 1'b0;
      egress_dispatch_free <= 1'b0;
      egress_ctrl_re_valid <= 1'b0;
      egress_ctrl_alloc_done <= 1'b0;
    end else begin
      egress_rob_free <= leave;
      egress_dispatch_free <= leave;
      egress_ctrl_re_valid <= leave;
      egress_ctrl_alloc_done <= leave && leave_head.last_in_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      egress_rob_free_slot  <= leave_head.slot;
      egress_ctrl_re_stat   <= leave_stat;
      egress_ctrl_alloc_tag <= leave_stat.alloc;
    end
  end

endmodule
