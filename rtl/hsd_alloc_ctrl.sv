// APB registers, descriptor queue, counters and the error interrupt.
// Strobes, protection and the completion tag are deliberately left unread.
module hsd_alloc_ctrl
  import hsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // APB
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // No register uses the top data bits, strobes must be all ones and protection is ignored.
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,
    output logic irq,
    // Ingest
    output logic ctrl_ingest_enable,
    output logic ctrl_ingest_pend_valid,
    output desc_t ctrl_ingest_pend_desc,
    output logic [TAG_W-1:0] ctrl_ingest_pend_tag,
    output logic [QUEUE_DEPTH-1:0][7:0] ctrl_ingest_pend_numbers,  // oldest first
    output logic [QUEUE_DEPTH-1:0] ctrl_ingest_pend_mask,
    output logic ctrl_ingest_budget_hold,
    input logic ingest_ctrl_take,
    input logic ingest_ctrl_err_misorder,
    input logic ingest_ctrl_err_short,
    input logic ingest_ctrl_err_notlast,
    output logic [QUEUE_DEPTH-1:0][7:0] ctrl_ingest_soft_numbers,  // by soft slot
    output logic [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_first,
    output logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] ctrl_ingest_soft_res,
    output logic [QUEUE_DEPTH-1:0][5:0] ctrl_ingest_soft_bytes,
    output logic [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_lead_last,  // last RE of the first beat
    output logic [QUEUE_DEPTH-1:0][3:0] ctrl_ingest_soft_lead_done,  // REs the first beat completes
    output logic [QUEUE_DEPTH-1:0][5:0] ctrl_ingest_soft_lead_part,  // bytes it puts in the next RE
    output logic [TAG_W:0] ctrl_ingest_soft_tail,
    input logic ingest_ctrl_err_amisorder,
    input logic ingest_ctrl_err_ashort,
    input logic ingest_ctrl_err_anotlast,
    // Egress
    input logic egress_ctrl_re_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the counted status flags are read, and allocations complete in order, so the tag is unused.
    input stat_beat_t egress_ctrl_re_stat,
    input logic egress_ctrl_alloc_done,
    input logic [TAG_W-1:0] egress_ctrl_alloc_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pool
    output logic [POOL_W-1:0] ctrl_dispatch_pool_max,
    output logic ctrl_dispatch_pool_load,
    input logic [POOL_W-1:0] dispatch_ctrl_pool_free,
    input logic [POOL_W-1:0] dispatch_ctrl_pool_lent
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NODES_TOTAL_W = 48;
  localparam int unsigned MAX_PRB_END = 273;
  localparam int unsigned MAX_SYMBOLS = 14;
  localparam int unsigned MAX_BUDGET = 512;
  localparam logic [POOL_W-1:0] POOL_MAX_RESET = POOL_W'(1024);
  localparam logic [POOL_W-1:0] POOL_MAX_MIN = POOL_W'(512);
  localparam int unsigned ERR_EVENTS_W = 6;
  localparam int unsigned APR_BEAT_BYTES = 16;

  // APB DECODE
  logic apb_active_q;
  logic apb_write;
  logic apb_read;
  logic push_write;
  logic push_bad;
  logic push_full;
  logic push_accept;
  logic pool_write;
  logic pool_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_active_q <= 1'b0;
    end else begin
      apb_active_q <= 1'b1;
    end
  end

  assign pready    = psel && apb_active_q;
  assign apb_write = psel && penable && pwrite && apb_active_q;
  assign apb_read  = psel && !pwrite && apb_active_q;

  // REGISTERS
  logic                 enable_q;
  logic  [ERR_BITS-1:0] err_q;
  logic  [ERR_BITS-1:0] err_en_q;
  logic  [ERR_BITS-1:0] err_set;
  logic  [  POOL_W-1:0] pool_max_q;
  desc_t                stage_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (apb_write && paddr == REG_CTRL) begin
      enable_q <= pwdata[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_en_q <= '0;
    end else if (apb_write && paddr == REG_ERR_EN) begin
      err_en_q <= pwdata[ERR_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_max_q <= POOL_MAX_RESET;
    end else if (pool_write && !pool_refused) begin
      pool_max_q <= pwdata[POOL_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_desc_q <= '0;
    end else if (apb_write) begin
      case (paddr)
        REG_DESC0: begin
          stage_desc_q.first_prb <= pwdata[8:0];
          stage_desc_q.num_prb   <= pwdata[24:16];
        end
        REG_DESC1: begin
          stage_desc_q.num_sym     <= pwdata[3:0];
          stage_desc_q.layers      <= pwdata[6:4];
          stage_desc_q.qm          <= pwdata[11:8];
          stage_desc_q.group       <= pwdata[15:12];
          stage_desc_q.order_mode  <= pwdata[17:16];
          stage_desc_q.radius_mode <= pwdata[30:28];
          stage_desc_q.unlimited   <= pwdata[20];
          stage_desc_q.stat_en     <= pwdata[21];
          stage_desc_q.soft_en     <= pwdata[22];
          stage_desc_q.post        <= pwdata[23];
          stage_desc_q.frac        <= pwdata[25:24];
          stage_desc_q.apr_frac    <= pwdata[27:26];
        end
        REG_DESC2: begin
          stage_desc_q.avg <= pwdata[9:0];
          stage_desc_q.cap <= pwdata[25:16];
        end
        REG_DESC3: begin
          stage_desc_q.clip      <= pwdata[6:0];
          stage_desc_q.alloc_num <= pwdata[15:8];
        end
        default: ;
      endcase
    end
  end

  // PUSH CHECKS
  logic layers_ok;
  logic qm_ok;
  logic group_ok;
  logic prb_ok;
  logic sym_ok;
  logic modes_ok;
  logic budget_ok;
  logic clip_ok;
  logic soft_ok;

  always_comb begin
    layers_ok = stage_desc_q.layers >= 3'd1 && stage_desc_q.layers <= 3'(MAX_LAYERS);
    qm_ok = stage_desc_q.qm inside {4'd2, 4'd4, 4'd6, 4'd8};
    group_ok = stage_desc_q.group inside {4'd4, 4'd6, 4'd12};
    prb_ok = stage_desc_q.num_prb != '0
        && 10'(stage_desc_q.first_prb) + 10'(stage_desc_q.num_prb) <= 10'(MAX_PRB_END);
    sym_ok = stage_desc_q.num_sym >= 4'd1 && stage_desc_q.num_sym <= 4'(MAX_SYMBOLS);
    modes_ok = stage_desc_q.order_mode <= ORDER_MIN_RESIDUAL;
    budget_ok = 10'(stage_desc_q.layers) <= stage_desc_q.avg
        && stage_desc_q.avg <= stage_desc_q.cap && stage_desc_q.cap <= 10'(MAX_BUDGET);
    clip_ok = stage_desc_q.clip != '0;
    soft_ok = stage_desc_q.soft_en || !stage_desc_q.post;
  end

  // Twelve subcarriers per PRB divide evenly into every legal group size, so
  // the multiple-of-GROUP rule needs no logic of its own.
  assign push_write = apb_write && paddr == REG_PUSH;
  assign push_bad = !(layers_ok && qm_ok && group_ok && prb_ok && sym_ok && modes_ok
                      && budget_ok && clip_ok && soft_ok);

  // DESCRIPTOR QUEUE
  desc_t               queue_desc_q [QUEUE_DEPTH];
  logic  [  TAG_W-1:0] held_head_q;
  logic  [  TAG_W-1:0] pend_head_q;
  logic  [  TAG_W-1:0] tail_q;
  logic  [COUNT_W-1:0] held_count_q;
  logic  [COUNT_W-1:0] pend_count_q;

  assign push_full   = held_count_q == COUNT_W'(QUEUE_DEPTH);
  assign push_accept = push_write && !push_bad && !push_full;

  always_ff @(posedge clk) begin
    if (push_accept) begin
      queue_desc_q[tail_q] <= stage_desc_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_head_q  <= '0;
      pend_head_q  <= '0;
      tail_q       <= '0;
      held_count_q <= '0;
      pend_count_q <= '0;
    end else begin
      if (push_accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (ingest_ctrl_take) begin
        pend_head_q <= pend_head_q + 1'b1;
      end
      if (egress_ctrl_alloc_done) begin
        held_head_q <= held_head_q + 1'b1;
      end
      held_count_q <= held_count_q + COUNT_W'(push_accept) - COUNT_W'(egress_ctrl_alloc_done);
      pend_count_q <= pend_count_q + COUNT_W'(push_accept) - COUNT_W'(ingest_ctrl_take);
    end
  end

  assign ctrl_ingest_enable     = enable_q;
  assign ctrl_ingest_pend_valid = pend_count_q != '0;
  assign ctrl_ingest_pend_desc  = queue_desc_q[pend_head_q];
  assign ctrl_ingest_pend_tag   = pend_head_q;

  // PENDING NUMBERS BY AGE
  always_comb begin
    for (int unsigned age = 0; age < QUEUE_DEPTH; age++) begin
      ctrl_ingest_pend_numbers[age] = queue_desc_q[pend_head_q+TAG_W'(age)].alloc_num;
      ctrl_ingest_pend_mask[age] = COUNT_W'(age) < pend_count_q;
    end
  end

  // SOFT DESCRIPTORS
  // Every accepted push advances the sequence count by its RE count, and a
  // soft one also enters the soft ring with its first sequence number. Ingest
  // keeps its own heads on the ring, which cannot overrun because every entry
  // is also held in the queue.
  localparam int unsigned SUBCARRIERS_PER_PRB = 12;

  logic [RUN_SEQ_W-1:0] seq_tail_q;
  logic [  INDEX_W-1:0] stage_res;
  logic [      TAG_W:0] soft_tail_q;
  logic [          7:0] soft_numbers_q  [QUEUE_DEPTH];
  logic [RUN_SEQ_W-1:0] soft_first_q    [QUEUE_DEPTH];
  logic [  INDEX_W-1:0] soft_res_q      [QUEUE_DEPTH];
  logic [          5:0] soft_bytes_q    [QUEUE_DEPTH];
  logic [RUN_SEQ_W-1:0] soft_lead_last_q[QUEUE_DEPTH];
  logic [          3:0] soft_lead_done_q[QUEUE_DEPTH];
  logic [          5:0] soft_lead_part_q[QUEUE_DEPTH];
  logic [          5:0] stage_bytes;
  logic [          3:0] stage_lead_done;
  logic [          3:0] stage_lead_last;

  // Whole REs in the first `span` bytes of an a priori allocation. The first
  // beat's figures are kept with the entry, so ingest can test a flagged beat
  // against its window without dividing on the way to tready.
  function automatic logic [3:0] res_in(input logic [5:0] span, input logic [5:0] size);
    logic [3:0] count;
    count = '0;
    for (int unsigned k = 1; k <= APR_BEAT_BYTES / 2; k++) begin
      if (9'(span) >= 9'(k) * 9'(size)) begin
        count = 4'(k);
      end
    end
    return count;
  endfunction

  assign stage_bytes = re_bytes(stage_desc_q.layers, stage_desc_q.qm);
  assign stage_lead_done = res_in(6'(APR_BEAT_BYTES), stage_bytes);
  assign stage_lead_last = res_in(6'(APR_BEAT_BYTES - 1), stage_bytes);

  assign stage_res = INDEX_W'(stage_desc_q.num_prb) * INDEX_W'(SUBCARRIERS_PER_PRB)
      * INDEX_W'(stage_desc_q.num_sym);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tail_q  <= '0;
      soft_tail_q <= '0;
    end else if (push_accept) begin
      seq_tail_q  <= seq_tail_q + RUN_SEQ_W'(stage_res);
      soft_tail_q <= soft_tail_q + (TAG_W + 1)'(stage_desc_q.soft_en);
    end
  end

  always_ff @(posedge clk) begin
    if (push_accept && stage_desc_q.soft_en) begin
      soft_numbers_q[soft_tail_q[TAG_W-1:0]] <= stage_desc_q.alloc_num;
      soft_first_q[soft_tail_q[TAG_W-1:0]] <= seq_tail_q;
      soft_res_q[soft_tail_q[TAG_W-1:0]] <= stage_res;
      soft_bytes_q[soft_tail_q[TAG_W-1:0]] <= stage_bytes;
      soft_lead_last_q[soft_tail_q[TAG_W-1:0]] <= seq_tail_q + RUN_SEQ_W'(stage_lead_last);
      soft_lead_done_q[soft_tail_q[TAG_W-1:0]] <= stage_lead_done;
      soft_lead_part_q[soft_tail_q[TAG_W-1:0]] <= 6'(APR_BEAT_BYTES)
          - 6'(stage_lead_done) * stage_bytes;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      ctrl_ingest_soft_numbers[slot]   = soft_numbers_q[slot];
      ctrl_ingest_soft_first[slot]     = soft_first_q[slot];
      ctrl_ingest_soft_res[slot]       = soft_res_q[slot];
      ctrl_ingest_soft_bytes[slot]     = soft_bytes_q[slot];
      ctrl_ingest_soft_lead_last[slot] = soft_lead_last_q[slot];
      ctrl_ingest_soft_lead_done[slot] = soft_lead_done_q[slot];
      ctrl_ingest_soft_lead_part[slot] = soft_lead_part_q[slot];
    end
  end

  assign ctrl_ingest_soft_tail = soft_tail_q;

  // STARTED UNLIMITED ALLOCATIONS
  // An entry is marked from its take until its last RE has left egress.
  logic [QUEUE_DEPTH-1:0] unlimited_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlimited_started_q <= '0;
    end else begin
      if (egress_ctrl_alloc_done) begin
        unlimited_started_q[held_head_q] <= 1'b0;
      end
      if (ingest_ctrl_take) begin
        unlimited_started_q[pend_head_q] <= queue_desc_q[pend_head_q].unlimited;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ingest_budget_hold <= 1'b0;
    end else begin
      ctrl_ingest_budget_hold <= |unlimited_started_q;
    end
  end

  // POOL CEILING
  assign pool_write   = apb_write && paddr == REG_POOL_MAX;
  assign pool_refused = held_count_q != '0 || pwdata[POOL_W-1:0] < POOL_MAX_MIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_dispatch_pool_load <= 1'b0;
    end else begin
      ctrl_dispatch_pool_load <= pool_write && !pool_refused;
    end
  end

  assign ctrl_dispatch_pool_max = pool_max_q;

  // ERRORS
  logic re_valid_q1;
  logic re_nlim_q1;

  always_comb begin
    err_set                = '0;
    err_set[ERR_BADDESC]   = push_write && push_bad;
    err_set[ERR_QFULL]     = push_write && push_full;
    err_set[ERR_MISORDER]  = ingest_ctrl_err_misorder;
    err_set[ERR_SHORT]     = ingest_ctrl_err_short;
    err_set[ERR_NOTLAST]   = ingest_ctrl_err_notlast;
    err_set[ERR_NLIM]      = re_valid_q1 && re_nlim_q1;
    err_set[ERR_POOLWR]    = pool_write && pool_refused;
    err_set[ERR_AMISORDER] = ingest_ctrl_err_amisorder;
    err_set[ERR_ASHORT]    = ingest_ctrl_err_ashort;
    err_set[ERR_ANOTLAST]  = ingest_ctrl_err_anotlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if (apb_write && paddr == REG_ERR) begin
      err_q <= (err_q & ~pwdata[ERR_BITS-1:0]) | err_set;
    end else begin
      err_q <= err_q | err_set;
    end
  end

  assign irq = |(err_q & err_en_q);
  assign pslverr = psel && penable && (err_set[ERR_BADDESC] || err_set[ERR_QFULL]
                                       || err_set[ERR_POOLWR]);

  // COUNTERS
  // Egress events are registered first to keep the 48-bit add off the port.
  logic                       re_exh_q1;
  logic                       re_capl_q1;
  logic                       re_cut_q1;
  logic                       re_tail_q1;
  logic                       re_zapr_q1;
  nodes_t                     re_nodes_q1;
  logic                       alloc_done_q1;
  logic   [NODES_TOTAL_W-1:0] nodes_total_q;
  logic   [             31:0] re_count_q;
  logic   [             31:0] exh_count_q;
  logic   [             31:0] cap_count_q;
  logic   [             31:0] cut_count_q;
  logic   [             31:0] tail_count_q;
  logic   [             31:0] alloc_count_q;
  logic   [             31:0] zapr_count_q;
  logic   [             31:0] err_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_q1   <= 1'b0;
      alloc_done_q1 <= 1'b0;
    end else begin
      re_valid_q1   <= egress_ctrl_re_valid;
      alloc_done_q1 <= egress_ctrl_alloc_done;
    end
  end

  always_ff @(posedge clk) begin
    if (egress_ctrl_re_valid) begin
      re_nodes_q1 <= egress_ctrl_re_stat.nodes;
      re_exh_q1   <= egress_ctrl_re_stat.exh;
      re_capl_q1  <= egress_ctrl_re_stat.capl;
      re_cut_q1   <= egress_ctrl_re_stat.cut;
      re_tail_q1  <= egress_ctrl_re_stat.tail;
      re_nlim_q1  <= egress_ctrl_re_stat.nlim;
      re_zapr_q1  <= egress_ctrl_re_stat.zapr;
    end
  end

  // The events of the APB access are summed apart from the stream events,
  // which come from flops, so the late access decode meets only a short sum.
  logic [ERR_EVENTS_W-1:0] stream_events;
  logic [             1:0] access_events;

  assign stream_events = ERR_EVENTS_W'(ingest_ctrl_err_misorder) + ERR_EVENTS_W'(ingest_ctrl_err_short)
      + ERR_EVENTS_W'(ingest_ctrl_err_notlast) + ERR_EVENTS_W'(err_set[ERR_NLIM])
      + ERR_EVENTS_W'(ingest_ctrl_err_ashort) + ERR_EVENTS_W'(ingest_ctrl_err_anotlast)
      + ERR_EVENTS_W'(ingest_ctrl_err_amisorder);
  assign access_events = 2'(err_set[ERR_BADDESC]) + 2'(err_set[ERR_QFULL])
      + 2'(err_set[ERR_POOLWR]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodes_total_q <= '0;
      re_count_q    <= '0;
      exh_count_q   <= '0;
      cap_count_q   <= '0;
      cut_count_q   <= '0;
      tail_count_q  <= '0;
      zapr_count_q  <= '0;
      alloc_count_q <= '0;
      err_count_q   <= '0;
    end else begin
      if (re_valid_q1) begin
        nodes_total_q <= nodes_total_q + NODES_TOTAL_W'(re_nodes_q1);
        re_count_q    <= re_count_q + 1'b1;
        exh_count_q   <= exh_count_q + 32'(re_exh_q1);
        cap_count_q   <= cap_count_q + 32'(re_capl_q1);
        cut_count_q   <= cut_count_q + 32'(re_cut_q1);
        tail_count_q  <= tail_count_q + 32'(re_tail_q1);
        zapr_count_q  <= zapr_count_q + 32'(re_zapr_q1);
      end
      if (alloc_done_q1) begin
        alloc_count_q <= alloc_count_q + 1'b1;
      end
      err_count_q <= err_count_q + 32'(stream_events) + 32'(access_events);
    end
  end

  // READ MUX
  always_comb begin
    prdata = '0;
    if (apb_read) begin
      case (paddr)
        REG_ID:          prdata = ID_VALUE;
        REG_CTRL:        prdata[0] = enable_q;
        REG_STATUS: begin
          prdata[0]     = held_count_q != '0;
          prdata[12:8]  = held_count_q;
          prdata[20:16] = pend_count_q;
        end
        REG_ERR:         prdata[ERR_BITS-1:0] = err_q;
        REG_ERR_EN:      prdata[ERR_BITS-1:0] = err_en_q;
        REG_POOL_MAX:    prdata[POOL_W-1:0] = pool_max_q;
        REG_POOL: begin
          prdata[POOL_W-1:0]     = dispatch_ctrl_pool_free;
          prdata[16+POOL_W-1:16] = dispatch_ctrl_pool_lent;
        end
        REG_TAIL_COUNT:  prdata = tail_count_q;
        REG_NODES_LO:    prdata = nodes_total_q[31:0];
        REG_NODES_HI:    prdata[NODES_TOTAL_W-33:0] = nodes_total_q[NODES_TOTAL_W-1:32];
        REG_RE_COUNT:    prdata = re_count_q;
        REG_EXH_COUNT:   prdata = exh_count_q;
        REG_CAP_COUNT:   prdata = cap_count_q;
        REG_CUT_COUNT:   prdata = cut_count_q;
        REG_ALLOC_COUNT: prdata = alloc_count_q;
        REG_ERR_COUNT:   prdata = err_count_q;
        REG_ZAPR_COUNT:  prdata = zapr_count_q;
        REG_DESC0: begin
          prdata[8:0]   = stage_desc_q.first_prb;
          prdata[24:16] = stage_desc_q.num_prb;
        end
        REG_DESC1: begin
          prdata[3:0]   = stage_desc_q.num_sym;
          prdata[6:4]   = stage_desc_q.layers;
          prdata[11:8]  = stage_desc_q.qm;
          prdata[15:12] = stage_desc_q.group;
          prdata[17:16] = stage_desc_q.order_mode;
          prdata[30:28] = stage_desc_q.radius_mode;
          prdata[20]    = stage_desc_q.unlimited;
          prdata[21]    = stage_desc_q.stat_en;
          prdata[22]    = stage_desc_q.soft_en;
          prdata[23]    = stage_desc_q.post;
          prdata[25:24] = stage_desc_q.frac;
          prdata[27:26] = stage_desc_q.apr_frac;
        end
        REG_DESC2: begin
          prdata[9:0]   = stage_desc_q.avg;
          prdata[25:16] = stage_desc_q.cap;
        end
        REG_DESC3: begin
          prdata[6:0]  = stage_desc_q.clip;
          prdata[15:8] = stage_desc_q.alloc_num;
        end
        default:         ;
      endcase
    end
  end

endmodule
