// Look-ahead paths of soft REs, paired in order with QR's group records.
module hsd_lookahead
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned RECORDS = LA_RECORDS,    // records in use, smaller only for proofs
    // Ingest stages at most LA_PATH_DEPTH REs, and the unit takes no more, so
    // one slot per RE serves the bundle buffer and the path FIFO alike. A
    // power of two.
    parameter int unsigned ENTRIES = LA_PATH_DEPTH
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ingest_la_valid,
    output logic     la_ingest_ready,
    input  rx_re_t   ingest_la_re,
    output logic     la_qr_free,
    input  logic     qr_la_take,
    input  logic     qr_la_grp_valid,
    input  la_grp_t  qr_la_grp,
    input  logic     qr_la_ord_valid,
    input  la_ord_t  qr_la_ord,
    output logic     la_rotate_valid,
    input  logic     rotate_la_ready,
    output la_path_t la_rotate_path
);

  // SIZES
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PRE_QUEUE = 2 ** $clog2(LA_PRE_LATENCY / 2 + 1);
  localparam int unsigned PRE_W = $clog2(PRE_QUEUE);
  localparam int unsigned PAIRS = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam int unsigned HELD_W = $clog2(RECORDS + 1);

  function automatic int unsigned pair_id(int unsigned i, int unsigned j);
    return i * (2 * MAX_LAYERS - i - 1) / 2 + j - i - 1;
  endfunction

  // G in chain units
  typedef logic signed [LA_GC_W-1:0] gc_part_t;

  typedef struct packed {
    gc_part_t im;
    gc_part_t re;
  } gc_cplx_t;

  // The chain rounds G to chain units first, so the entries above the
  // diagonal are kept rounded and shifted back on the way out, which the
  // chain's own rounding maps to the same value. The intake needs the
  // diagonal at full width.
  typedef struct packed {
    g_part_t [MAX_LAYERS-1:0] diag;
    gc_cplx_t [PAIRS-1:0] upper;
  } gram_t;

  function automatic gc_part_t chain_units(g_part_t part);
    return LA_GC_W'((part + g_part_t'(1 << (LA_CHAIN_SHIFT - 1))) >>> LA_CHAIN_SHIFT);
  endfunction

  // Order of an RE in the unit
  typedef struct packed {
    logic [LA_REC_W-1:0] rec;
    logic token;  // erased, no work
    logic last;  // last RE of its group, frees the record
  } ticket_t;

  typedef struct packed {
    ticket_t ticket;
    logic [SEQ_W-1:0] seq;
  } pre_ctl_t;

  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // RECORD FLAGS
  // A record's channel is open to the intake from its write until the
  // group's last RE passes the intake, and its order is open to the chain
  // from its write until the last RE leaves for the chain, which frees it.
  logic [RECORDS-1:0] chan_ok_q;
  logic [RECORDS-1:0] ord_ok_q;
  order_t ord_q[RECORDS];
  logic [HELD_W-1:0] held_q;
  logic [HELD_W-1:0] held_next;
  logic free_q;
  logic rec_free;  // the chain has read what the last RE needs
  logic [LA_REC_W-1:0] rec_free_id;
  logic rec_close;  // the last RE passed the intake
  logic [LA_REC_W-1:0] intake_rec_q;

  assign held_next  = held_q + HELD_W'(qr_la_take) - HELD_W'(rec_free);
  assign la_qr_free = free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      free_q    <= 1'b0;
      chan_ok_q <= '0;
      ord_ok_q  <= '0;
    end else begin
      held_q <= held_next;
      free_q <= held_next < HELD_W'(RECORDS);
      for (int unsigned r = 0; r < RECORDS; r++) begin
        if (rec_close && intake_rec_q == LA_REC_W'(r)) begin
          chan_ok_q[r] <= 1'b0;
        end else if (qr_la_grp_valid && qr_la_grp.rec == LA_REC_W'(r)) begin
          chan_ok_q[r] <= 1'b1;
        end
        if (rec_free && rec_free_id == LA_REC_W'(r)) begin
          ord_ok_q[r] <= 1'b0;
        end else if (qr_la_ord_valid && qr_la_ord.rec == LA_REC_W'(r)) begin
          ord_ok_q[r] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qr_la_ord_valid) begin
      ord_q[qr_la_ord.rec] <= qr_la_ord.order;
    end
  end

  // RECORD STORE
  // The records stay in flops, because a register file tile of 64 entries
  // with eight of them used takes more area.
  logic [3:0] sh_q[RECORDS];
  ant_vec_t [MAX_LAYERS-1:0] h_q[RECORDS];
  gram_t gram_q[RECORDS];
  gram_t gram_wdata;

  always_comb begin
    for (int unsigned i = 0; i < MAX_LAYERS; i++) begin
      gram_wdata.diag[i] = qr_la_grp.g[i][i].re;
      for (int unsigned j = i + 1; j < MAX_LAYERS; j++) begin
        gram_wdata.upper[pair_id(i, j)].re = chain_units(qr_la_grp.g[i][j].re);
        gram_wdata.upper[pair_id(i, j)].im = chain_units(qr_la_grp.g[i][j].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qr_la_grp_valid) begin
      sh_q[qr_la_grp.rec] <= qr_la_grp.sh;
      h_q[qr_la_grp.rec] <= qr_la_grp.h;
      gram_q[qr_la_grp.rec] <= gram_wdata;
    end
  end

  // INTAKE
  // An RE that is searched, or erased and last in its group, takes the
  // current record once its channel is written. Any other erased RE passes
  // as a token.
  logic in_needs_rec;
  logic in_take;
  logic took_q;
  logic [ENTRY_W:0] unit_count_q;  // REs from the intake to the path FIFO's output
  logic path_pop;

  assign in_needs_rec = !ingest_la_re.tag.erased || ingest_la_re.tag.last_in_group;
  assign la_ingest_ready = run_q && !took_q && unit_count_q < (ENTRY_W + 1)'(ENTRIES)
      && !(ingest_la_valid && in_needs_rec && !chan_ok_q[intake_rec_q]);
  assign in_take = ingest_la_valid && la_ingest_ready;
  assign rec_close = in_take && ingest_la_re.tag.last_in_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q       <= 1'b0;
      intake_rec_q <= '0;
      unit_count_q <= '0;
    end else begin
      took_q <= in_take;
      if (rec_close) begin
        intake_rec_q <= (intake_rec_q == LA_REC_W'(RECORDS - 1)) ? '0 : intake_rec_q + 1'b1;
      end
      unit_count_q <= unit_count_q + (ENTRY_W + 1)'(in_take) - (ENTRY_W + 1)'(path_pop);
    end
  end

  // Intake pipeline
  // The bundle's valid is not read, because every RE leaves on the queue's
  // own delay. The checker holds the two in step.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pre_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  la_bundle_t pre_bundle;

  hsd_lookahead_pre u_pre (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_pre_valid (in_take && !ingest_la_re.tag.erased),
      .frame_pre_re    (ingest_la_re),
      .frame_pre_sh    (sh_q[intake_rec_q]),
      .frame_pre_h     (h_q[intake_rec_q]),
      .frame_pre_gdiag (gram_q[intake_rec_q].diag),
      .pre_frame_valid (pre_valid),
      .pre_frame_bundle(pre_bundle)
  );

  // Every RE, token or not, leaves the intake LA_PRE_LATENCY cycles after
  // it was taken, so the queue beside the pipeline pops on a fixed delay.
  logic [LA_PRE_LATENCY-1:0] due_q;
  logic pre_due;
  pre_ctl_t pre_ctl_q[PRE_QUEUE];
  pre_ctl_t pre_in;
  pre_ctl_t pre_head;
  logic [PRE_W-1:0] pre_wr_q;
  logic [PRE_W-1:0] pre_rd_q;

  assign pre_in.ticket.rec = intake_rec_q;
  assign pre_in.ticket.token = ingest_la_re.tag.erased;
  assign pre_in.ticket.last = ingest_la_re.tag.last_in_group;
  assign pre_in.seq = ingest_la_re.tag.seq;
  assign pre_due = due_q[LA_PRE_LATENCY-1];
  assign pre_head = pre_ctl_q[pre_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q    <= '0;
      pre_wr_q <= '0;
      pre_rd_q <= '0;
    end else begin
      due_q <= {due_q[LA_PRE_LATENCY-2:0], in_take};
      if (in_take) begin
        pre_wr_q <= pre_wr_q + 1'b1;
      end
      if (pre_due) begin
        pre_rd_q <= pre_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      pre_ctl_q[pre_wr_q] <= pre_in;
    end
  end

  // BUNDLE BUFFER
  // Bundles wait here for their group's order. A token's entry holds its
  // sequence number alone.
  la_bundle_t buf_wdata;
  la_bundle_t buf_rdata;
  ticket_t ticket_q[ENTRIES];
  ticket_t head;
  logic [ENTRY_W-1:0] buf_wr_q;
  logic [ENTRY_W-1:0] buf_rd_q;
  logic [ENTRY_W-1:0] buf_rd_next;
  logic [ENTRY_W-1:0] buf_raddr;
  logic [ENTRY_W:0] buf_count_q;
  logic issue;

  always_comb begin
    buf_wdata = pre_bundle;
    if (pre_head.ticket.token) begin
      buf_wdata = '0;
      buf_wdata.seq = pre_head.seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q    <= '0;
      buf_rd_q    <= '0;
      buf_count_q <= '0;
    end else begin
      if (pre_due) begin
        buf_wr_q <= buf_wr_q + 1'b1;
      end
      if (issue) begin
        buf_rd_q <= buf_rd_next;
      end
      buf_count_q <= buf_count_q + (ENTRY_W + 1)'(pre_due) - (ENTRY_W + 1)'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (pre_due) begin
      ticket_q[buf_wr_q] <= pre_head.ticket;
    end
  end

  // The RAM reads the entry that heads the buffer in the next cycle, so the
  // chain takes the head's bundle straight from it.
  assign head = ticket_q[buf_rd_q];
  assign buf_rd_next = buf_rd_q + 1'b1;
  assign buf_raddr = issue ? buf_rd_next : buf_rd_q;

  hsd_ram_1r1w #(
      .WIDTH($bits(la_bundle_t)),
      .DEPTH(ENTRIES)
  ) u_bundle (
      .clk  (clk),
      .we   (pre_due),
      .waddr(buf_wr_q),
      .wdata(buf_wdata),
      .re   (1'b1),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // CHAIN ISSUE
  // The head goes to the chain once its RAM reads are done and, unless it is
  // a token that frees nothing, once its order is written. An order written
  // in this cycle is taken from QR directly.
  logic head_ready_q;
  logic issued_q;
  logic head_needs_ord;
  logic ord_now;
  logic head_ord_ok;
  order_t head_order;
  gram_t head_gram;
  g_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] chain_g;

  assign head_needs_ord = !head.token || head.last;
  assign ord_now = qr_la_ord_valid && qr_la_ord.rec == head.rec;
  assign head_ord_ok = ord_ok_q[head.rec] || ord_now;
  assign head_order = ord_ok_q[head.rec] ? ord_q[head.rec] : qr_la_ord.order;
  assign issue = head_ready_q && !issued_q && (!head_needs_ord || head_ord_ok);
  assign rec_free = issue && head.last;
  assign rec_free_id = head.rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ready_q <= 1'b0;
      issued_q     <= 1'b0;
    end else begin
      head_ready_q <= issue ? buf_count_q >= (ENTRY_W + 1)'(2) : buf_count_q != '0;
      issued_q     <= issue;
    end
  end

  always_comb begin
    head_gram = gram_q[head.rec];
    chain_g   = '0;
    for (int unsigned i = 0; i < MAX_LAYERS; i++) begin
      chain_g[i][i].re = head_gram.diag[i];
      for (int unsigned j = i + 1; j < MAX_LAYERS; j++) begin
        chain_g[i][j].re = g_part_t'(head_gram.upper[pair_id(i, j)].re) <<< LA_CHAIN_SHIFT;
        chain_g[i][j].im = g_part_t'(head_gram.upper[pair_id(i, j)].im) <<< LA_CHAIN_SHIFT;
      end
    end
  end

  logic chain_valid;
  la_path_t chain_path;

  hsd_lookahead_chain u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_chain_valid (issue),
      .frame_chain_token (head.token),
      .frame_chain_bundle(buf_rdata),
      .frame_chain_g     (chain_g),
      .frame_chain_order (head_order),
      .chain_frame_valid (chain_valid),
      .chain_frame_path  (chain_path)
  );

  // PATH FIFO
  // The head waits in an output register. A path that finds the FIFO empty
  // is offered to rotation in the cycle it leaves the chain and goes to the
  // output register if rotation does not take it. Any other path is read
  // back from the register file a cycle before the output register frees.
  la_path_t path_rdata;
  la_path_t out_q;
  logic out_valid_q;
  logic out_pop;
  logic out_free;
  logic path_through;
  logic path_through_pop;
  logic path_bypass;
  logic path_store;
  logic path_read;
  logic read_pend_q;
  logic [ENTRY_W-1:0] path_wr_q;
  logic [ENTRY_W-1:0] path_rd_q;
  logic [ENTRY_W:0] path_count_q;  // entries in the register file

  assign path_through = chain_valid && path_count_q == '0 && !read_pend_q && !out_valid_q;
  assign path_through_pop = path_through && rotate_la_ready;
  assign out_pop = out_valid_q && rotate_la_ready;
  assign path_pop = out_pop || path_through_pop;
  assign out_free = !out_valid_q || out_pop;
  assign path_read = path_count_q != '0 && !read_pend_q && out_free;
  assign path_bypass = chain_valid && path_count_q == '0 && !read_pend_q && out_free
      && !path_through_pop;
  assign path_store = chain_valid && !path_bypass && !path_through_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      read_pend_q  <= 1'b0;
      path_wr_q    <= '0;
      path_rd_q    <= '0;
      path_count_q <= '0;
    end else begin
      out_valid_q <= read_pend_q || path_bypass || !out_free;
      read_pend_q <= path_read;
      if (path_store) begin
        path_wr_q <= path_wr_q + 1'b1;
      end
      if (path_read) begin
        path_rd_q <= path_rd_q + 1'b1;
      end
      path_count_q <= path_count_q + (ENTRY_W + 1)'(path_store) - (ENTRY_W + 1)'(path_read);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pend_q) begin
      out_q <= path_rdata;
    end else if (path_bypass) begin
      out_q <= chain_path;
    end
  end

  hsd_ram_1r1w #(
      .WIDTH($bits(la_path_t)),
      .DEPTH(ENTRIES)
  ) u_path (
      .clk  (clk),
      .we   (path_store),
      .waddr(path_wr_q),
      .wdata(chain_path),
      .re   (path_read),
      .raddr(path_rd_q),
      .rdata(path_rdata)
  );

  assign la_rotate_valid = out_valid_q || path_through;
  assign la_rotate_path  = out_valid_q ? out_q : chain_path;

endmodule
