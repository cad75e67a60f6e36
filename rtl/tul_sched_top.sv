// Eight-class time-sensitive egress scheduler for one Ethernet port.
module tul_sched_top
  import tul_pkg::*;
#(
  parameter int unsigned Classes = NumClasses
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,

  // FABRIC
  input  logic                    s_axis_tvalid_i,
  output logic                    s_axis_tready_o,
  input  logic [DataWidth-1:0]    s_axis_tdata_i,
  input  logic [KeepWidth-1:0]    s_axis_tkeep_i,
  input  logic                    s_axis_tlast_i,
  input  logic [ClassWidth:0]     s_axis_tuser_i,

  // TIME OF DAY
  input  logic [PtpSecWidth-1:0]  ptp_sec_i,
  input  logic [PtpNsecWidth-1:0] ptp_nsec_i,
  input  logic [PtpFracWidth-1:0] ptp_frac_i,

  // APB
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [15:0]             paddr_i,
  input  logic [31:0]             pwdata_i,
  input  logic [3:0]              pstrb_i,
  input  logic [2:0]              pprot_i,
  output logic                    pready_o,
  output logic [31:0]             prdata_o,
  output logic                    pslverr_o,

  // MAC STATUS
  input  logic [1:0]              mac_link_rate_i,
  input  logic                    mac_verified_i,

  // TRANSMIT STREAM
  output logic                    tx_valid_o,
  input  logic                    tx_ready_i,
  output logic [DataWidth-1:0]    tx_data_o,
  output logic [KeepWidth-1:0]    tx_keep_o,
  output logic                    tx_last_o,
  output logic                    tx_express_o,
  output logic                    tx_start_o,
  output logic [1:0]              tx_frame_cnt_o,
  output logic [1:0]              tx_frag_cnt_o,
  output logic                    tx_final_o,

  output logic                    irq_o
);

  // RESET
  logic rst_n;

  tul_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // CONFIGURATION AND STATUS
  global_cfg_t  global_cfg;
  class_cfg_t   class_cfg        [Classes];
  gate_cfg_t    gate_cfg;
  logic         config_change;
  list_req_t    list_req;
  list_rsp_t    list_rsp;
  gate_status_t gate_status;
  logic         list_change_done;

  // GATE STATE
  gate_info_t   gate_info        [Classes];
  logic [Classes-1:0] gate_now;
  logic         hold;
  logic         step;

  // BUFFER
  alloc_req_t   alloc_req;
  alloc_rsp_t   alloc_rsp;
  row_wr_t      row_wr;
  logic         row_wr_ready;
  commit_t      commit;
  logic         abort;
  cell_count_t  cells_free;
  cell_count_t  cells_held       [Classes];
  head_info_t   head             [Classes];
  head_info_t   shaper_head      [Classes];

  // READ CHANNELS, INDEXED BY chan_e
  chan_reserve_t chan_reserve    [2];
  logic [1:0]   chan_cancel;
  logic [1:0]   chan_start;
  logic [1:0]   chan_done;
  chan_word_t   chan_word        [2];
  logic [1:0]   chan_word_valid;
  logic [1:0]   chan_word_ready;

  // SELECTION AND SHAPING
  logic [Classes-1:0] shaper_eligible;
  credit_t      credit           [Classes];
  cand_t        express_cand;
  cand_t        preempt_cand;
  logic [Classes-1:0] class_busy;
  logic         remainder_valid;
  class_t       remainder_class;
  logic         preempt_active;
  link_rate_e   link_rate;

  // EVENTS
  frag_start_t  frag_start;
  frag_start_t  frag_cut;
  class_event_t tx_frame;
  drop_event_t  drop_event;
  drop_event_t  tx_discard;
  drop_event_t  head_drop_event;
  logic [Classes-1:0] head_drop;
  logic [1:0]   chan_discard;
  logic [Classes-1:0] cqf_overrun;
  logic         orphan_word;
  logic [WireWidth-1:0] hold_advance;
  logic [WireWidth-1:0] release_advance;

  assign link_rate = link_rate_e'(mac_link_rate_i);

  // REGISTER FILE
  tul_regfile #(
    .Classes (Classes)
  ) u_regfile (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .psel_i             (psel_i),
    .penable_i          (penable_i),
    .pwrite_i           (pwrite_i),
    .paddr_i            (paddr_i),
    .pwdata_i           (pwdata_i),
    .pstrb_i            (pstrb_i),
    .pprot_i            (pprot_i),
    .pready_o           (pready_o),
    .prdata_o           (prdata_o),
    .pslverr_o          (pslverr_o),
    .global_cfg_o       (global_cfg),
    .class_cfg_o        (class_cfg),
    .gate_cfg_o         (gate_cfg),
    .config_change_o    (config_change),
    .list_req_o         (list_req),
    .list_rsp_i         (list_rsp),
    .gate_status_i      (gate_status),
    .list_change_done_i (list_change_done),
    .link_rate_i        (link_rate),
    .mac_verified_i     (mac_verified_i),
    .preempt_active_i   (preempt_active),
    .cells_free_i       (cells_free),
    .cells_held_i       (cells_held),
    .credit_i           (credit),
    .drop_event_i       (drop_event),
    .tx_discard_i       (tx_discard),
    .head_drop_i        (head_drop_event),
    .cqf_overrun_i      (cqf_overrun),
    .orphan_word_i      (orphan_word),
    .tx_frame_i         (tx_frame),
    .hold_advance_i     (hold_advance),
    .release_advance_i  (release_advance),
    .irq_o              (irq_o)
  );

  // GATE CONTROL ENGINE
  tul_gate_engine #(
    .Classes (Classes)
  ) u_gate_engine (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ptp_sec_i          (ptp_sec_i),
    .ptp_nsec_i         (ptp_nsec_i),
    .ptp_frac_i         (ptp_frac_i),
    .gate_cfg_i         (gate_cfg),
    .config_change_i    (config_change),
    .class_cfg_i        (class_cfg),
    .list_req_i         (list_req),
    .list_rsp_o         (list_rsp),
    .gate_status_o      (gate_status),
    .list_change_done_o (list_change_done),
    .gate_info_o        (gate_info),
    .gate_now_o         (gate_now),
    .hold_o             (hold),
    .step_o             (step)
  );

  // ENQUEUE
  tul_enqueue #(
    .Classes (Classes)
  ) u_enqueue (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .s_axis_tuser_i  (s_axis_tuser_i),
    .global_cfg_i    (global_cfg),
    .class_cfg_i     (class_cfg),
    .gate_now_i      (gate_now),
    .cells_free_i    (cells_free),
    .cells_held_i    (cells_held),
    .alloc_req_o     (alloc_req),
    .alloc_rsp_i     (alloc_rsp),
    .row_wr_o        (row_wr),
    .row_wr_ready_i  (row_wr_ready),
    .commit_o        (commit),
    .abort_o         (abort),
    .drop_event_o    (drop_event),
    .orphan_word_o   (orphan_word)
  );

  // BUFFER MANAGER
  tul_buffer_mgr #(
    .Classes (Classes)
  ) u_buffer_mgr (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .alloc_req_i       (alloc_req),
    .alloc_rsp_o       (alloc_rsp),
    .row_wr_i          (row_wr),
    .row_wr_ready_o    (row_wr_ready),
    .commit_i          (commit),
    .abort_i           (abort),
    .cells_free_o      (cells_free),
    .cells_held_o      (cells_held),
    .head_o            (head),
    .shaper_head_o     (shaper_head),
    .chan_reserve_i    (chan_reserve),
    .chan_cancel_i     (chan_cancel),
    .chan_start_i      (chan_start),
    .chan_done_i       (chan_done),
    .chan_discard_i    (chan_discard),
    .head_drop_i       (head_drop),
    .chan_word_o       (chan_word),
    .chan_word_valid_o (chan_word_valid),
    .chan_word_ready_i (chan_word_ready)
  );

  // SHAPER BANK
  tul_shaper_bank #(
    .Classes (Classes)
  ) u_shaper_bank (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .global_cfg_i (global_cfg),
    .class_cfg_i  (class_cfg),
    .link_rate_i  (link_rate),
    .gate_now_i   (gate_now),
    .gate_info_i  (gate_info),
    .head_i       (shaper_head),
    .frag_start_i (frag_start),
    .frag_cut_i   (frag_cut),
    .remainder_valid_i (remainder_valid),
    .remainder_class_i (remainder_class),
    .credit_o     (credit),
    .eligible_o   (shaper_eligible),
    .cqf_overrun_o (cqf_overrun)
  );

  // TRANSMISSION SELECTION
  tul_tx_select #(
    .Classes (Classes)
  ) u_tx_select (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .head_i            (head),
    .gate_info_i       (gate_info),
    .shaper_eligible_i (shaper_eligible),
    .class_cfg_i       (class_cfg),
    .link_rate_i       (link_rate),
    .hold_i            (hold),
    .preempt_active_i  (preempt_active),
    .class_busy_i      (class_busy),
    .remainder_valid_i (remainder_valid),
    .remainder_class_i (remainder_class),
    .express_cand_o    (express_cand),
    .preempt_cand_o    (preempt_cand),
    .head_drop_o       (head_drop),
    .head_drop_event_o (head_drop_event)
  );

  // PREEMPTION CONTROLLER AND TRANSMIT PATH
  tul_preempt_ctrl #(
    .Classes (Classes)
  ) u_preempt_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .express_cand_i    (express_cand),
    .preempt_cand_i    (preempt_cand),
    .global_cfg_i      (global_cfg),
    .class_cfg_i       (class_cfg),
    .link_rate_i       (link_rate),
    .mac_verified_i    (mac_verified_i),
    .gate_info_i       (gate_info),
    .hold_i            (hold),
    .step_i            (step),
    .chan_reserve_o    (chan_reserve),
    .chan_cancel_o     (chan_cancel),
    .chan_start_o      (chan_start),
    .chan_done_o       (chan_done),
    .chan_discard_o    (chan_discard),
    .chan_word_i       (chan_word),
    .chan_word_valid_i (chan_word_valid),
    .chan_word_ready_o (chan_word_ready),
    .tx_valid_o        (tx_valid_o),
    .tx_ready_i        (tx_ready_i),
    .tx_data_o         (tx_data_o),
    .tx_keep_o         (tx_keep_o),
    .tx_last_o         (tx_last_o),
    .tx_express_o      (tx_express_o),
    .tx_start_o        (tx_start_o),
    .tx_frame_cnt_o    (tx_frame_cnt_o),
    .tx_frag_cnt_o     (tx_frag_cnt_o),
    .tx_final_o        (tx_final_o),
    .class_busy_o      (class_busy),
    .remainder_valid_o (remainder_valid),
    .remainder_class_o (remainder_class),
    .preempt_active_o  (preempt_active),
    .frag_start_o      (frag_start),
    .frag_cut_o        (frag_cut),
    .tx_frame_o        (tx_frame),
    .tx_discard_o      (tx_discard),
    .hold_advance_o    (hold_advance),
    .release_advance_o (release_advance)
  );

endmodule
