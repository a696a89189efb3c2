// Himalaya-SD soft-output MIMO sphere detector.
module hsd_top
  import hsd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES  // engines built, 1 to NUM_ENGINES
) (
    input  logic         clk,
    input  logic         rst_n,
    // APB
    input  logic [ 11:0] paddr,
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    input  logic [  2:0] pprot,
    output logic         pready,
    output logic [ 31:0] prdata,
    output logic         pslverr,
    // Channel estimator
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [127:0] s_axis_tdata,
    input  logic [ 23:0] s_axis_tuser,
    input  logic         s_axis_tlast,
    // Channel decoder
    input  logic         s_axis_apr_tvalid,
    output logic         s_axis_apr_tready,
    input  logic [127:0] s_axis_apr_tdata,
    input  logic [  8:0] s_axis_apr_tuser,
    input  logic         s_axis_apr_tlast,
    // LLRs
    output logic         m_axis_llr_tvalid,
    input  logic         m_axis_llr_tready,
    output logic [127:0] m_axis_llr_tdata,
    output logic [ 15:0] m_axis_llr_tkeep,
    output logic         m_axis_llr_tlast,
    output logic [  3:0] m_axis_llr_tuser,
    // Per-RE status
    output logic         m_axis_stat_tvalid,
    input  logic         m_axis_stat_tready,
    output logic [127:0] m_axis_stat_tdata,
    output logic         m_axis_stat_tlast,
    output logic         irq
);

  // RESET
  logic rst_sync_n;

  hsd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Allocation numbers of the pending descriptors, oldest first
  typedef logic [QUEUE_DEPTH-1:0][7:0] numbers_t;

  // INTERCONNECT
  logic                                          ctrl_ingest_enable;
  logic                                          ctrl_ingest_pend_valid;
  desc_t                                         ctrl_ingest_pend_desc;
  logic         [      TAG_W-1:0]                ctrl_ingest_pend_tag;
  numbers_t                                      ctrl_ingest_pend_numbers;
  logic         [QUEUE_DEPTH-1:0]                ctrl_ingest_pend_mask;
  logic                                          ctrl_ingest_budget_hold;
  logic                                          ingest_ctrl_take;
  logic                                          ingest_ctrl_err_misorder;
  logic                                          ingest_ctrl_err_short;
  logic                                          ingest_ctrl_err_notlast;
  numbers_t                                      ctrl_ingest_soft_numbers;
  logic         [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_first;
  logic         [QUEUE_DEPTH-1:0][  INDEX_W-1:0] ctrl_ingest_soft_res;
  logic         [QUEUE_DEPTH-1:0][          5:0] ctrl_ingest_soft_bytes;
  logic         [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_lead_last;
  logic         [QUEUE_DEPTH-1:0][          3:0] ctrl_ingest_soft_lead_done;
  logic         [QUEUE_DEPTH-1:0][          5:0] ctrl_ingest_soft_lead_part;
  logic         [        TAG_W:0]                ctrl_ingest_soft_tail;
  logic                                          ingest_ctrl_err_amisorder;
  logic                                          ingest_ctrl_err_ashort;
  logic                                          ingest_ctrl_err_anotlast;
  logic                                          egress_ctrl_re_valid;
  stat_beat_t                                    egress_ctrl_re_stat;
  logic                                          egress_ctrl_alloc_done;
  logic         [      TAG_W-1:0]                egress_ctrl_alloc_tag;
  logic         [     POOL_W-1:0]                ctrl_dispatch_pool_max;
  logic                                          ctrl_dispatch_pool_load;
  logic         [     POOL_W-1:0]                dispatch_ctrl_pool_free;
  logic         [     POOL_W-1:0]                dispatch_ctrl_pool_lent;

  logic                                          ingest_qr_valid;
  logic                                          qr_ingest_ready;
  qr_in_t                                        ingest_qr_group;
  logic                                          ingest_rotate_valid;
  logic                                          rotate_ingest_ready;
  rx_re_t                                        ingest_rotate_re;
  logic                                          dispatch_ingest_taken;
  logic         [            4:0]                egress_ingest_bytes;
  logic                                          egress_ingest_stall;
  time_t                                         ingest_now;
  logic                                          ingest_now_step;
  logic                                          ingest_cap_valid;
  budget_t                                       ingest_cap;
  logic         [      SEQ_W-1:0]                ingest_cap_seq;

  logic                                          ingest_la_valid;
  logic                                          la_ingest_ready;
  rx_re_t                                        ingest_la_re;
  logic                                          la_qr_free;
  logic                                          qr_la_take;
  logic                                          qr_la_grp_valid;
  la_grp_t                                       qr_la_grp;
  logic                                          qr_la_ord_valid;
  la_ord_t                                       qr_la_ord;
  logic                                          la_rotate_valid;
  logic                                          rotate_la_ready;
  la_path_t                                      la_rotate_path;

  logic                                          qr_rstore_valid;
  logic                                          rstore_qr_ready;
  rentry_t                                       qr_rstore_entry;
  logic                                          qr_rotate_valid;
  logic                                          rotate_qr_ready;
  qr_out_t                                       qr_rotate_group;

  logic                                          rotate_dispatch_valid;
  logic                                          dispatch_rotate_ready;
  rot_out_t                                      rotate_dispatch_re;

  logic                                          dispatch_rstore_rd_en;
  logic         [      GRP_W-1:0]                dispatch_rstore_rd_grp;
  rentry_t                                       rstore_dispatch_rd_data;
  logic                                          dispatch_rstore_release;
  logic         [      GRP_W-1:0]                dispatch_rstore_release_grp;

  logic         [NUM_ENGINES-1:0]                engine_dispatch_ready;
  logic         [NUM_ENGINES-1:0]                dispatch_engine_load_valid;
  eng_load_t                                     dispatch_engine_load;
  logic         [NUM_ENGINES-1:0]                engine_dispatch_topup_req;
  topup_t       [NUM_ENGINES-1:0]                engine_dispatch_topup_need;
  logic         [NUM_ENGINES-1:0]                dispatch_engine_topup_valid;
  topup_t                                        dispatch_engine_topup_nodes;
  logic         [NUM_ENGINES-1:0]                engine_llr_valid;
  age_t         [NUM_ENGINES-1:0]                engine_llr_age;
  logic         [NUM_ENGINES-1:0]                llr_engine_grant;
  eng_done_t    [NUM_ENGINES-1:0]                engine_llr_done;

  logic                                          dispatch_llr_erase_valid;
  logic                                          llr_dispatch_erase_ready;
  re_tag_t                                       dispatch_llr_erase_tag;
  logic                                          llr_dispatch_credit_valid;
  pool_credit_t                                  llr_dispatch_credit;

  logic                                          dispatch_apr_wr_en;
  logic         [     SLOT_W-1:0]                dispatch_apr_wr_slot;
  llr_bytes_t                                    dispatch_apr_wr_bytes;
  logic                                          llr_apr_rd_en;
  logic         [     SLOT_W-1:0]                llr_apr_rd_slot;
  logic                                          apr_llr_rd_valid;
  logic                                          apr_llr_rd_retry;
  llr_bytes_t                                    apr_llr_rd_bytes;
  logic                                          llr_rob_valid;
  rob_rec_t                                      llr_rob_rec;
  logic                                          egress_rob_rd_en;
  logic         [     SLOT_W-1:0]                egress_rob_rd_slot;
  logic                                          rob_egress_rd_valid;
  logic                                          rob_egress_rd_retry;
  rob_rec_t                                      rob_egress_rd_data;
  logic                                          egress_rob_free;
  logic         [     SLOT_W-1:0]                egress_rob_free_slot;
  logic                                          egress_dispatch_free;

  // ALLOCATION CONTROL
  hsd_alloc_ctrl u_alloc_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .paddr                     (paddr),
      .psel                      (psel),
      .penable                   (penable),
      .pwrite                    (pwrite),
      .pwdata                    (pwdata),
      .pstrb                     (pstrb),
      .pprot                     (pprot),
      .pready                    (pready),
      .prdata                    (prdata),
      .pslverr                   (pslverr),
      .irq                       (irq),
      .ctrl_ingest_enable        (ctrl_ingest_enable),
      .ctrl_ingest_pend_valid    (ctrl_ingest_pend_valid),
      .ctrl_ingest_pend_desc     (ctrl_ingest_pend_desc),
      .ctrl_ingest_pend_tag      (ctrl_ingest_pend_tag),
      .ctrl_ingest_pend_numbers  (ctrl_ingest_pend_numbers),
      .ctrl_ingest_pend_mask     (ctrl_ingest_pend_mask),
      .ctrl_ingest_budget_hold   (ctrl_ingest_budget_hold),
      .ingest_ctrl_take          (ingest_ctrl_take),
      .ingest_ctrl_err_misorder  (ingest_ctrl_err_misorder),
      .ingest_ctrl_err_short     (ingest_ctrl_err_short),
      .ingest_ctrl_err_notlast   (ingest_ctrl_err_notlast),
      .ctrl_ingest_soft_numbers  (ctrl_ingest_soft_numbers),
      .ctrl_ingest_soft_first    (ctrl_ingest_soft_first),
      .ctrl_ingest_soft_res      (ctrl_ingest_soft_res),
      .ctrl_ingest_soft_bytes    (ctrl_ingest_soft_bytes),
      .ctrl_ingest_soft_lead_last(ctrl_ingest_soft_lead_last),
      .ctrl_ingest_soft_lead_done(ctrl_ingest_soft_lead_done),
      .ctrl_ingest_soft_lead_part(ctrl_ingest_soft_lead_part),
      .ctrl_ingest_soft_tail     (ctrl_ingest_soft_tail),
      .ingest_ctrl_err_amisorder (ingest_ctrl_err_amisorder),
      .ingest_ctrl_err_ashort    (ingest_ctrl_err_ashort),
      .ingest_ctrl_err_anotlast  (ingest_ctrl_err_anotlast),
      .egress_ctrl_re_valid      (egress_ctrl_re_valid),
      .egress_ctrl_re_stat       (egress_ctrl_re_stat),
      .egress_ctrl_alloc_done    (egress_ctrl_alloc_done),
      .egress_ctrl_alloc_tag     (egress_ctrl_alloc_tag),
      .ctrl_dispatch_pool_max    (ctrl_dispatch_pool_max),
      .ctrl_dispatch_pool_load   (ctrl_dispatch_pool_load),
      .dispatch_ctrl_pool_free   (dispatch_ctrl_pool_free),
      .dispatch_ctrl_pool_lent   (dispatch_ctrl_pool_lent)
  );

  // INGEST
  hsd_ingest u_ingest (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .s_axis_tvalid             (s_axis_tvalid),
      .s_axis_tready             (s_axis_tready),
      .s_axis_tdata              (s_axis_tdata),
      .s_axis_tuser              (s_axis_tuser),
      .s_axis_tlast              (s_axis_tlast),
      .s_axis_apr_tvalid         (s_axis_apr_tvalid),
      .s_axis_apr_tready         (s_axis_apr_tready),
      .s_axis_apr_tdata          (s_axis_apr_tdata),
      .s_axis_apr_tuser          (s_axis_apr_tuser),
      .s_axis_apr_tlast          (s_axis_apr_tlast),
      .ctrl_ingest_enable        (ctrl_ingest_enable),
      .ctrl_ingest_pend_valid    (ctrl_ingest_pend_valid),
      .ctrl_ingest_pend_desc     (ctrl_ingest_pend_desc),
      .ctrl_ingest_pend_tag      (ctrl_ingest_pend_tag),
      .ctrl_ingest_pend_numbers  (ctrl_ingest_pend_numbers),
      .ctrl_ingest_pend_mask     (ctrl_ingest_pend_mask),
      .ctrl_ingest_budget_hold   (ctrl_ingest_budget_hold),
      .ingest_ctrl_take          (ingest_ctrl_take),
      .ingest_ctrl_err_misorder  (ingest_ctrl_err_misorder),
      .ingest_ctrl_err_short     (ingest_ctrl_err_short),
      .ingest_ctrl_err_notlast   (ingest_ctrl_err_notlast),
      .ctrl_ingest_soft_numbers  (ctrl_ingest_soft_numbers),
      .ctrl_ingest_soft_first    (ctrl_ingest_soft_first),
      .ctrl_ingest_soft_res      (ctrl_ingest_soft_res),
      .ctrl_ingest_soft_bytes    (ctrl_ingest_soft_bytes),
      .ctrl_ingest_soft_lead_last(ctrl_ingest_soft_lead_last),
      .ctrl_ingest_soft_lead_done(ctrl_ingest_soft_lead_done),
      .ctrl_ingest_soft_lead_part(ctrl_ingest_soft_lead_part),
      .ctrl_ingest_soft_tail     (ctrl_ingest_soft_tail),
      .ingest_ctrl_err_amisorder (ingest_ctrl_err_amisorder),
      .ingest_ctrl_err_ashort    (ingest_ctrl_err_ashort),
      .ingest_ctrl_err_anotlast  (ingest_ctrl_err_anotlast),
      .ingest_qr_valid           (ingest_qr_valid),
      .qr_ingest_ready           (qr_ingest_ready),
      .ingest_qr_group           (ingest_qr_group),
      .ingest_rotate_valid       (ingest_rotate_valid),
      .rotate_ingest_ready       (rotate_ingest_ready),
      .ingest_rotate_re          (ingest_rotate_re),
      .ingest_la_valid           (ingest_la_valid),
      .la_ingest_ready           (la_ingest_ready),
      .ingest_la_re              (ingest_la_re),
      .dispatch_ingest_taken     (dispatch_ingest_taken),
      .egress_ingest_bytes       (egress_ingest_bytes),
      .egress_ingest_stall       (egress_ingest_stall),
      .ingest_now                (ingest_now),
      .ingest_now_step           (ingest_now_step),
      .ingest_cap_valid          (ingest_cap_valid),
      .ingest_cap                (ingest_cap),
      .ingest_cap_seq            (ingest_cap_seq)
  );

  // QR AND ORDERING
  hsd_qr u_qr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ingest_qr_valid(ingest_qr_valid),
      .qr_ingest_ready(qr_ingest_ready),
      .ingest_qr_group(ingest_qr_group),
      .qr_rstore_valid(qr_rstore_valid),
      .rstore_qr_ready(rstore_qr_ready),
      .qr_rstore_entry(qr_rstore_entry),
      .qr_rotate_valid(qr_rotate_valid),
      .rotate_qr_ready(rotate_qr_ready),
      .qr_rotate_group(qr_rotate_group),
      .la_qr_free     (la_qr_free),
      .qr_la_take     (qr_la_take),
      .qr_la_grp_valid(qr_la_grp_valid),
      .qr_la_grp      (qr_la_grp),
      .qr_la_ord_valid(qr_la_ord_valid),
      .qr_la_ord      (qr_la_ord)
  );

  // LOOK-AHEAD
  hsd_lookahead u_lookahead (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ingest_la_valid(ingest_la_valid),
      .la_ingest_ready(la_ingest_ready),
      .ingest_la_re   (ingest_la_re),
      .la_qr_free     (la_qr_free),
      .qr_la_take     (qr_la_take),
      .qr_la_grp_valid(qr_la_grp_valid),
      .qr_la_grp      (qr_la_grp),
      .qr_la_ord_valid(qr_la_ord_valid),
      .qr_la_ord      (qr_la_ord),
      .la_rotate_valid(la_rotate_valid),
      .rotate_la_ready(rotate_la_ready),
      .la_rotate_path (la_rotate_path)
  );

  // ROTATION
  hsd_rotate u_rotate (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ingest_rotate_valid  (ingest_rotate_valid),
      .rotate_ingest_ready  (rotate_ingest_ready),
      .ingest_rotate_re     (ingest_rotate_re),
      .qr_rotate_valid      (qr_rotate_valid),
      .rotate_qr_ready      (rotate_qr_ready),
      .qr_rotate_group      (qr_rotate_group),
      .la_rotate_valid      (la_rotate_valid),
      .rotate_la_ready      (rotate_la_ready),
      .la_rotate_path       (la_rotate_path),
      .rotate_dispatch_valid(rotate_dispatch_valid),
      .dispatch_rotate_ready(dispatch_rotate_ready),
      .rotate_dispatch_re   (rotate_dispatch_re)
  );

  // R STORE
  hsd_rstore u_rstore (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .qr_rstore_valid            (qr_rstore_valid),
      .rstore_qr_ready            (rstore_qr_ready),
      .qr_rstore_entry            (qr_rstore_entry),
      .dispatch_rstore_rd_en      (dispatch_rstore_rd_en),
      .dispatch_rstore_rd_grp     (dispatch_rstore_rd_grp),
      .rstore_dispatch_rd_data    (rstore_dispatch_rd_data),
      .dispatch_rstore_release    (dispatch_rstore_release),
      .dispatch_rstore_release_grp(dispatch_rstore_release_grp)
  );

  // DISPATCHER AND BUDGET POOL
  hsd_dispatch u_dispatch (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .rotate_dispatch_valid      (rotate_dispatch_valid),
      .dispatch_rotate_ready      (dispatch_rotate_ready),
      .rotate_dispatch_re         (rotate_dispatch_re),
      .dispatch_rstore_rd_en      (dispatch_rstore_rd_en),
      .dispatch_rstore_rd_grp     (dispatch_rstore_rd_grp),
      .rstore_dispatch_rd_data    (rstore_dispatch_rd_data),
      .dispatch_rstore_release    (dispatch_rstore_release),
      .dispatch_rstore_release_grp(dispatch_rstore_release_grp),
      .engine_dispatch_ready      (engine_dispatch_ready),
      .dispatch_engine_load_valid (dispatch_engine_load_valid),
      .dispatch_engine_load       (dispatch_engine_load),
      .engine_dispatch_topup_req  (engine_dispatch_topup_req),
      .engine_dispatch_topup_need (engine_dispatch_topup_need),
      .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
      .dispatch_engine_topup_nodes(dispatch_engine_topup_nodes),
      .dispatch_apr_wr_en         (dispatch_apr_wr_en),
      .dispatch_apr_wr_slot       (dispatch_apr_wr_slot),
      .dispatch_apr_wr_bytes      (dispatch_apr_wr_bytes),
      .dispatch_llr_erase_valid   (dispatch_llr_erase_valid),
      .llr_dispatch_erase_ready   (llr_dispatch_erase_ready),
      .dispatch_llr_erase_tag     (dispatch_llr_erase_tag),
      .llr_dispatch_credit_valid  (llr_dispatch_credit_valid),
      .llr_dispatch_credit        (llr_dispatch_credit),
      .egress_dispatch_free       (egress_dispatch_free),
      .dispatch_ingest_taken      (dispatch_ingest_taken),
      .ingest_now                 (ingest_now),
      .ingest_cap_valid           (ingest_cap_valid),
      .ingest_cap                 (ingest_cap),
      .ingest_cap_seq             (ingest_cap_seq),
      .ctrl_dispatch_pool_max     (ctrl_dispatch_pool_max),
      .ctrl_dispatch_pool_load    (ctrl_dispatch_pool_load),
      .dispatch_ctrl_pool_free    (dispatch_ctrl_pool_free),
      .dispatch_ctrl_pool_lent    (dispatch_ctrl_pool_lent)
  );

  // SEARCH ENGINES
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hsd_engine u_engine (
        .clk                        (clk),
        .rst_n                      (rst_sync_n),
        .dispatch_engine_load_valid (dispatch_engine_load_valid[engine]),
        .dispatch_engine_load       (dispatch_engine_load),
        .engine_dispatch_ready      (engine_dispatch_ready[engine]),
        .engine_dispatch_topup_req  (engine_dispatch_topup_req[engine]),
        .engine_dispatch_topup_need (engine_dispatch_topup_need[engine]),
        .dispatch_engine_topup_valid(dispatch_engine_topup_valid[engine]),
        .dispatch_engine_topup_nodes(dispatch_engine_topup_nodes),
        .ingest_cap_valid           (ingest_cap_valid),
        .ingest_cap                 (ingest_cap),
        .ingest_now                 (ingest_now),
        .ingest_now_step            (ingest_now_step),
        .engine_llr_valid           (engine_llr_valid[engine]),
        .engine_llr_age             (engine_llr_age[engine]),
        .llr_engine_grant           (llr_engine_grant[engine]),
        .engine_llr_done            (engine_llr_done[engine])
    );
  end

  // Slots without an engine are never ready and never report.
  for (genvar engine = ENGINES; engine < NUM_ENGINES; engine++) begin : g_absent
    assign engine_dispatch_ready[engine] = 1'b0;
    assign engine_dispatch_topup_req[engine] = 1'b0;
    assign engine_dispatch_topup_need[engine] = '0;
    assign engine_llr_valid[engine] = 1'b0;
    assign engine_llr_age[engine] = '0;
    assign engine_llr_done[engine] = '0;
  end

  // LLR UNIT
  hsd_llr u_llr (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .engine_llr_valid         (engine_llr_valid),
      .engine_llr_age           (engine_llr_age),
      .llr_engine_grant         (llr_engine_grant),
      .engine_llr_done          (engine_llr_done),
      .dispatch_llr_erase_valid (dispatch_llr_erase_valid),
      .llr_dispatch_erase_ready (llr_dispatch_erase_ready),
      .dispatch_llr_erase_tag   (dispatch_llr_erase_tag),
      .llr_apr_rd_en            (llr_apr_rd_en),
      .llr_apr_rd_slot          (llr_apr_rd_slot),
      .apr_llr_rd_valid         (apr_llr_rd_valid),
      .apr_llr_rd_retry         (apr_llr_rd_retry),
      .apr_llr_rd_bytes         (apr_llr_rd_bytes),
      .llr_rob_valid            (llr_rob_valid),
      .llr_rob_rec              (llr_rob_rec),
      .llr_dispatch_credit_valid(llr_dispatch_credit_valid),
      .llr_dispatch_credit      (llr_dispatch_credit)
  );

  // A PRIORI RAM
  hsd_rob_apr u_rob_apr (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dispatch_apr_wr_en   (dispatch_apr_wr_en),
      .dispatch_apr_wr_slot (dispatch_apr_wr_slot),
      .dispatch_apr_wr_bytes(dispatch_apr_wr_bytes),
      .llr_apr_rd_en        (llr_apr_rd_en),
      .llr_apr_rd_slot      (llr_apr_rd_slot),
      .apr_llr_rd_valid     (apr_llr_rd_valid),
      .apr_llr_rd_retry     (apr_llr_rd_retry),
      .apr_llr_rd_bytes     (apr_llr_rd_bytes)
  );

  // REORDER AND EGRESS
  hsd_rob u_rob (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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

  hsd_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .egress_rob_rd_en      (egress_rob_rd_en),
      .egress_rob_rd_slot    (egress_rob_rd_slot),
      .rob_egress_rd_valid   (rob_egress_rd_valid),
      .rob_egress_rd_retry   (rob_egress_rd_retry),
      .rob_egress_rd_data    (rob_egress_rd_data),
      .egress_rob_free       (egress_rob_free),
      .egress_rob_free_slot  (egress_rob_free_slot),
      .m_axis_llr_tvalid     (m_axis_llr_tvalid),
      .m_axis_llr_tready     (m_axis_llr_tready),
      .m_axis_llr_tdata      (m_axis_llr_tdata),
      .m_axis_llr_tkeep      (m_axis_llr_tkeep),
      .m_axis_llr_tlast      (m_axis_llr_tlast),
      .m_axis_llr_tuser      (m_axis_llr_tuser),
      .m_axis_stat_tvalid    (m_axis_stat_tvalid),
      .m_axis_stat_tready    (m_axis_stat_tready),
      .m_axis_stat_tdata     (m_axis_stat_tdata),
      .m_axis_stat_tlast     (m_axis_stat_tlast),
      .egress_dispatch_free  (egress_dispatch_free),
      .egress_ctrl_re_valid  (egress_ctrl_re_valid),
      .egress_ctrl_re_stat   (egress_ctrl_re_stat),
      .egress_ctrl_alloc_done(egress_ctrl_alloc_done),
      .egress_ctrl_alloc_tag (egress_ctrl_alloc_tag),
      .egress_ingest_bytes   (egress_ingest_bytes),
      .egress_ingest_stall   (egress_ingest_stall)
  );

endmodule
