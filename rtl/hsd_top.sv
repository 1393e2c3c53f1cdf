// ============================================================================
// hsd_top.sv : die-to-die link adapter top level
// ============================================================================

module hsd_top
  import hsd_pkg::*;
#(
    parameter int unsigned AXI_ID_W = 8,
    parameter int unsigned AXI_ADDR_W = 64,
    parameter int unsigned AXI_USER_W = 0,
    localparam int unsigned AXI_USER_PW = (AXI_USER_W > 0) ? AXI_USER_W : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // PHY
    output phy_words_t o_phy_tx_word,
    input  phy_words_t i_phy_rx_word,
    input  phy_mask_t  i_phy_rx_valid,
    output phy_codes_t o_phy_data_code,
    output phy_codes_t o_phy_mon_code,
    input  phy_words_t i_phy_mon_word,
    input  phy_mask_t  i_phy_clk_good,
    output phy_mask_t  o_phy_tx_elec_idle,
    output phy_mask_t  o_phy_rx_low_power,
    input  phy_mask_t  i_phy_rx_elec_idle,

    // Sideband
    output logic o_sb_clk,
    output logic o_sb_data,
    input  logic i_sb_clk,
    input  logic i_sb_data,

    // AXI4 subordinate
    input  logic [   AXI_ID_W-1:0] i_s_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_s_axi_awaddr,
    input  logic [            7:0] i_s_axi_awlen,
    input  logic [            2:0] i_s_axi_awsize,
    input  logic [            1:0] i_s_axi_awburst,
    input  logic                   i_s_axi_awlock,
    input  logic [            3:0] i_s_axi_awcache,
    input  logic [            2:0] i_s_axi_awprot,
    input  logic [            3:0] i_s_axi_awqos,
    input  logic [            3:0] i_s_axi_awregion,
    input  logic [AXI_USER_PW-1:0] i_s_axi_awuser,
    input  logic                   i_s_axi_awvalid,
    output logic                   o_s_axi_awready,
    input  logic [          511:0] i_s_axi_wdata,
    input  logic [           63:0] i_s_axi_wstrb,
    input  logic                   i_s_axi_wlast,
    input  logic                   i_s_axi_wvalid,
    output logic                   o_s_axi_wready,
    output logic [   AXI_ID_W-1:0] o_s_axi_bid,
    output logic [            1:0] o_s_axi_bresp,
    output logic                   o_s_axi_bvalid,
    input  logic                   i_s_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_s_axi_araddr,
    input  logic [            7:0] i_s_axi_arlen,
    input  logic [            2:0] i_s_axi_arsize,
    input  logic [            1:0] i_s_axi_arburst,
    input  logic                   i_s_axi_arlock,
    input  logic [            3:0] i_s_axi_arcache,
    input  logic [            2:0] i_s_axi_arprot,
    input  logic [            3:0] i_s_axi_arqos,
    input  logic [            3:0] i_s_axi_arregion,
    input  logic [AXI_USER_PW-1:0] i_s_axi_aruser,
    input  logic                   i_s_axi_arvalid,
    output logic                   o_s_axi_arready,
    output logic [   AXI_ID_W-1:0] o_s_axi_rid,
    output logic [          511:0] o_s_axi_rdata,
    output logic [            1:0] o_s_axi_rresp,
    output logic                   o_s_axi_rlast,
    output logic                   o_s_axi_rvalid,
    input  logic                   i_s_axi_rready,

    // AXI4 manager
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [            7:0] o_m_axi_awlen,
    output logic [            2:0] o_m_axi_awsize,
    output logic [            1:0] o_m_axi_awburst,
    output logic                   o_m_axi_awlock,
    output logic [            3:0] o_m_axi_awcache,
    output logic [            2:0] o_m_axi_awprot,
    output logic [            3:0] o_m_axi_awqos,
    output logic [            3:0] o_m_axi_awregion,
    output logic [AXI_USER_PW-1:0] o_m_axi_awuser,
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [          511:0] o_m_axi_wdata,
    output logic [           63:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [            1:0] i_m_axi_bresp,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [            7:0] o_m_axi_arlen,
    output logic [            2:0] o_m_axi_arsize,
    output logic [            1:0] o_m_axi_arburst,
    output logic                   o_m_axi_arlock,
    output logic [            3:0] o_m_axi_arcache,
    output logic [            2:0] o_m_axi_arprot,
    output logic [            3:0] o_m_axi_arqos,
    output logic [            3:0] o_m_axi_arregion,
    output logic [AXI_USER_PW-1:0] o_m_axi_aruser,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [          511:0] i_m_axi_rdata,
    input  logic [            1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,

    // Message interface
    input  logic         i_msg_tx_valid,
    input  logic [  1:0] i_msg_tx_class,
    input  logic [511:0] i_msg_tx_data,
    output logic [  3:0] o_msg_tx_credit,
    output logic         o_msg_rx_valid,
    output logic [  1:0] o_msg_rx_class,
    output logic [511:0] o_msg_rx_data,
    input  logic [  3:0] i_msg_rx_credit,

    // AXI4-Stream
    input  logic         i_st_tx_tvalid,
    output logic         o_st_tx_tready,
    input  logic [511:0] i_st_tx_tdata,
    input  logic [ 63:0] i_st_tx_tkeep,
    input  logic         i_st_tx_tlast,
    output logic         o_st_rx_tvalid,
    input  logic         i_st_rx_tready,
    output logic [511:0] o_st_rx_tdata,
    output logic [ 63:0] o_st_rx_tkeep,
    output logic         o_st_rx_tlast,

    // APB4
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // Status
    output logic o_link_up,
    output logic o_irq
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Configuration and events
  csr_cfg_t                                            cfg;
  csr_evt_t                                            evt;

  // Link state
  ltsm_state_e                                         lt_state;
  retrain_cause_e                                      lt_retrain_cause;
  logic                                                link_active;
  logic                                                link_up;
  logic                                                link_clear;
  tx_pattern_e                                         tx_pattern;

  // Sideband training traffic
  logic                                                sb_treq_valid;
  sb_payload_t                                         sb_treq_payload;
  logic                                                sb_treq_ready;
  logic                                                sb_trsp_valid;
  sb_payload_t                                         sb_trsp_payload;
  logic                                                sb_treq_fail;
  logic                                                sb_tind_valid;
  sb_payload_t                                         sb_tind_payload;
  logic                                                sb_tind_hello;
  logic                                                sb_tind_rsp_valid;
  sb_payload_t                                         sb_tind_rsp_payload;

  // Sideband register traffic
  logic                                                sb_rreq_valid;
  sb_payload_t                                         sb_rreq_payload;
  logic                                                sb_rreq_ready;
  logic                                                sb_rrsp_valid;
  sb_payload_t                                         sb_rrsp_payload;
  logic                                                sb_rreq_fail;
  logic                                                sb_rind_valid;
  sb_payload_t                                         sb_rind_payload;
  logic                                                sb_rind_rsp_valid;
  sb_payload_t                                         sb_rind_rsp_payload;

  // Eye training
  phy_mask_t                                           dll_lane_enable;
  logic                                                dll_sweep_start;
  logic                                                dll_sweep_done;
  phy_mask_t                                           dll_lane_pass;
  logic                                                dll_track_en;
  logic                                                dll_retrain_req;
  phy_codes_t                                          dll_eye_lo;
  phy_codes_t                                          dll_eye_hi;
  logic                                                dll_retrain_move;
  phy_mask_t                                           dll_move_done;
  phy_mask_t                                           dll_move_fail;
  logic                                                dll_move_hold;
  logic                                                dll_move_urgent;

  // Eye-copy move
  logic                                                move_active;
  lane_idx_t                                           move_lane;
  logic                                                move_down;
  logic                                                move_to_mon;
  logic                                                move_to_data;
  logic                                                move_commit;
  phy_mask_t                                           move_room_down;
  phy_mask_t                                           move_room_up;

  // Alignment
  logic                                                align_search;
  phy_mask_t                                           align_lane_enable;
  phy_mask_t                                           align_lane_locked;
  phy_mask_t                                           align_lane_deskewed;
  logic                                                align_done;
  module_skew_t                                        align_module_skew;
  logic                                                align_module_skew_valid;
  logic                                                align_modules_apart;
  logic                                                align_modules_in_range;
  logic                                                map_tx_modules_in_range;
  phy_words_t                                          align_word;
  phy_mask_t                                           align_marker;

  // Lane map
  logic                                                map_load;
  phy_mask_t                                           map_tx_good;
  phy_mask_t                                           map_rx_good;
  logic                                                map_tx_ok;
  logic                                                map_tx_half;
  logic                                                map_rx_ok;
  logic                                                map_rx_half;
  logic                                                map_tx_fec_request;
  logic                                                map_rx_fec_request;
  lane_map_t                                           map_tx_map;
  lane_map_t                                           map_rx_map;
  data_words_t                                         tx_logical_word;
  phy_words_t                                          tx_pattern_word;
  data_words_t                                         rx_logical_word;
  logic           [NUM_DATA_LANES-1:0]                 rx_logical_marker;

  // Lane FEC
  logic                                                map_tx_fec;
  logic                                                map_rx_fec;
  lane_idx_t                                           map_tx_parity_lane;
  lane_idx_t                                           map_rx_parity_lane;
  tx_pattern_e                                         tx_lane_pattern;
  word_t                                               tx_parity_word;
  word_t                                               rx_parity_word;
  logic                                                rx_parity_valid;
  fec_cnt_t                                            rx_fec_cnt;

  // Egress chunk ports, one per protocol stream
  logic           [ NUM_PROTOCOLS-1:0]                 egr_valid;
  logic           [ NUM_PROTOCOLS-1:0]                 egr_more;
  logic           [ NUM_PROTOCOLS-1:0][           2:0] egr_count;
  chunk_t         [ NUM_PROTOCOLS-1:0]                 egr_slots;
  logic           [ NUM_PROTOCOLS-1:0]                 egr_take;
  logic                                                egr_short;

  // Ingress chunk bus
  logic                                                ing_valid;
  chunk_tag_e                                          ing_tag;
  logic                                                ing_short;
  chunk_t                                              ing_chunk;

  // Replay
  replay_mode_e                                        rp_mode;
  seq_t                                                rp_seq;
  beat_t                                               rp_beat;
  flit_tags_t                                          rp_tags;
  logic                                                tx_beat_pre;
  beat_idx_t                                           tx_beat_pre_idx;
  logic                                                tx_new_beat_valid;
  beat_idx_t                                           tx_new_beat_idx;
  beat_t                                               tx_new_beat;
  logic                                                tx_new_flit_end;
  logic                                                tx_new_flit_data;
  flit_tags_t                                          tx_new_flit_tags;
  logic                                                rp_timeout_burst;
  logic                                                rp_replay_all;

  // Receive sequence state
  logic                                                rx_hdr_valid;
  logic                                                rx_hdr_ack_valid;
  seq_t                                                rx_hdr_ack;
  logic                                                rx_hdr_nak;
  logic                                                rx_ack_valid;
  seq_t                                                rx_ack_seq;
  logic                                                rx_nak_req;
  logic                                                tx_nak_sent;
  logic                                                rx_lost_lock;
  logic                                                rx_crc_burst;
  logic                                                rx_framed;
  logic                                                sel_mode;
  logic                                                rx_nak_sel;
  logic                                                rx_hdr_sel;
  logic                                                rx_release_busy;
  logic                                                rp_unacked_valid;
  logic           [       UNACK_W-1:0]                 rp_unacked_count;
  logic                                                rp_pm_busy;
  logic                                                rp_pm_unacked;
  logic                                                tx_pm_flit_busy;
  logic                                                rx_partner_hold;
  logic                                                rx_ack_owed;
  logic                                                rx_idle_flit;
  logic                                                tx_hdr_sent;

  // Low-power idle
  logic                                                pm_partner_support;
  pm_exit_t                                            pm_partner_blocks;
  logic                                                pm_tx_idle_req;
  logic                                                pm_tx_exit_req;
  logic                                                pm_tx_idle_start;
  logic                                                pm_tx_exit_done;
  logic                                                pm_tx_hold;
  phy_mask_t                                           pm_rx_lanes;
  logic                                                pm_rx_idle;
  logic                                                pm_rx_gate;
  logic                                                pm_rx_wake;
  logic                                                pm_exit_comma;
  logic                                                pm_exit_framed;
  logic                                                pm_exit_marker;
  logic                                                pm_exit_offset_err;
  logic                                                pm_catch_up;
  logic                                                pm_retrain;
  pm_tx_state_e                                        pm_tx_state;
  pm_rx_state_e                                        pm_rx_state;
  pm_exit_cause_e                                      pm_exit_cause;
  phy_mask_t                                           align_valid;
  logic           [NUM_DATA_LANES-1:0]                 rx_logical_valid;

  // Credits
  logic           [   NUM_CLASSES-1:0]                 cred_req_valid;
  logic           [   NUM_CLASSES-1:0][CRED_REQ_W-1:0] cred_req_slots;
  logic           [   NUM_CLASSES-1:0]                 cred_gnt;
  logic           [   NUM_CLASSES-1:0][CRED_RET_W-1:0] cred_ret;
  cred_field_t                                         cred_tx_field;
  logic                                                cred_tx_field_taken;
  logic                                                cred_owed;
  logic                                                rx_cred_valid;
  cred_field_t                                         rx_cred_field;
  logic                                                pool_load;
  pool_vec_t                                           partner_pool;
  pool_vec_t                                           cred_avail;

  assign o_link_up = link_active;

  // ==========================================================================
  // Reset distribution
  // ==========================================================================

  // Units, one reset copy each
  localparam int unsigned RST_SB = 0;
  localparam int unsigned RST_LTSM = 1;
  localparam int unsigned RST_DLL_CTL = 2;
  localparam int unsigned RST_ALIGN = 3;
  localparam int unsigned RST_LANE_MAP = 4;
  localparam int unsigned RST_TX = 5;
  localparam int unsigned RST_RX = 6;
  localparam int unsigned RST_REPLAY = 7;
  localparam int unsigned RST_CREDIT = 8;
  localparam int unsigned RST_AXI = 9;
  localparam int unsigned RST_MSG = 10;
  localparam int unsigned RST_CSR = 11;
  localparam int unsigned RST_PM = 12;
  localparam int unsigned RST_UNITS = 13;

  logic                 root_rst_n;
  logic [RST_UNITS-1:0] unit_rst_n;

  // The reset input is registered once and then copied per unit, so it
  // reaches no unit logic and no output port in the cycle it arrives.
  hsd_reset #(
      .COPIES(1)
  ) u_rst_root (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(root_rst_n)
  );

  hsd_reset #(
      .COPIES(RST_UNITS)
  ) u_rst_unit (
      .i_clk  (i_clk),
      .i_rst_n(root_rst_n),
      .o_rst_n(unit_rst_n)
  );

  // ==========================================================================
  // Physical layer
  // ==========================================================================

  hsd_sb u_sb (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_SB]),
      .o_sb_clk          (o_sb_clk),
      .o_sb_data         (o_sb_data),
      .i_sb_clk          (i_sb_clk),
      .i_sb_data         (i_sb_data),
      .i_timeout         (cfg.sb_timeout),
      .i_retry_limit     (cfg.sb_retry_limit),
      .i_treq_valid      (sb_treq_valid),
      .i_treq_payload    (sb_treq_payload),
      .o_treq_ready      (sb_treq_ready),
      .o_trsp_valid      (sb_trsp_valid),
      .o_trsp_payload    (sb_trsp_payload),
      .o_treq_fail       (sb_treq_fail),
      .o_tind_valid      (sb_tind_valid),
      .o_tind_payload    (sb_tind_payload),
      .o_tind_hello      (sb_tind_hello),
      .i_tind_rsp_valid  (sb_tind_rsp_valid),
      .i_tind_rsp_payload(sb_tind_rsp_payload),
      .i_rreq_valid      (sb_rreq_valid),
      .i_rreq_payload    (sb_rreq_payload),
      .o_rreq_ready      (sb_rreq_ready),
      .o_rrsp_valid      (sb_rrsp_valid),
      .o_rrsp_payload    (sb_rrsp_payload),
      .o_rreq_fail       (sb_rreq_fail),
      .o_rind_valid      (sb_rind_valid),
      .o_rind_payload    (sb_rind_payload),
      .i_rind_rsp_valid  (sb_rind_rsp_valid),
      .i_rind_rsp_payload(sb_rind_rsp_payload),
      .o_evt_crc_err     (evt.sb_crc_err),
      .o_evt_retry       (evt.sb_retry),
      .o_evt_give_up     (evt.sb_give_up)
  );

  hsd_ltsm u_ltsm (
      .i_clk                    (i_clk),
      .i_rst_n                  (unit_rst_n[RST_LTSM]),
      .i_train_enable           (cfg.train_enable),
      .i_sw_retrain             (cfg.sw_retrain),
      .i_retrain_limit          (cfg.retrain_limit),
      .i_phy_clk_good           (i_phy_clk_good),
      .i_phy_rx_valid           (i_phy_rx_valid),
      .o_treq_valid             (sb_treq_valid),
      .o_treq_payload           (sb_treq_payload),
      .i_treq_ready             (sb_treq_ready),
      .i_trsp_valid             (sb_trsp_valid),
      .i_trsp_payload           (sb_trsp_payload),
      .i_treq_fail              (sb_treq_fail),
      .i_tind_valid             (sb_tind_valid),
      .i_tind_payload           (sb_tind_payload),
      .i_tind_hello             (sb_tind_hello),
      .o_tind_rsp_valid         (sb_tind_rsp_valid),
      .o_tind_rsp_payload       (sb_tind_rsp_payload),
      .i_rreq_fail              (sb_rreq_fail),
      .o_dll_lane_enable        (dll_lane_enable),
      .o_dll_sweep_start        (dll_sweep_start),
      .i_dll_sweep_done         (dll_sweep_done),
      .i_dll_lane_pass          (dll_lane_pass),
      .o_dll_track_en           (dll_track_en),
      .i_dll_retrain_req        (dll_retrain_req),
      .o_align_search           (align_search),
      .o_align_lane_enable      (align_lane_enable),
      .i_align_done             (align_done),
      .i_align_lane_ok          (align_lane_deskewed),
      .o_map_load               (map_load),
      .o_map_tx_good            (map_tx_good),
      .o_map_rx_good            (map_rx_good),
      .i_fec_request            (cfg.fec_request),
      .o_map_tx_fec_request     (map_tx_fec_request),
      .o_map_rx_fec_request     (map_rx_fec_request),
      .i_map_tx_ok              (map_tx_ok),
      .i_map_rx_ok              (map_rx_ok),
      .i_map_tx_half            (map_tx_half),
      .i_map_rx_half            (map_rx_half),
      .i_map_tx_modules         (map_tx_ok),
      .i_map_rx_modules         (map_rx_ok),
      .i_rx_modules_in_range    (align_modules_in_range),
      .o_map_tx_modules_in_range(map_tx_modules_in_range),
      .o_tx_pattern             (tx_pattern),
      .i_rx_framed              (rx_framed),
      .i_rx_lost_lock           (rx_lost_lock),
      .i_rx_crc_burst           (rx_crc_burst),
      .i_rp_timeout_burst       (rp_timeout_burst),
      .o_rp_replay_all          (rp_replay_all),
      .o_pool_load              (pool_load),
      .o_partner_pool           (partner_pool),
      .o_state                  (lt_state),
      .o_link_active            (link_active),
      .o_link_up                (link_up),
      .o_link_clear             (link_clear),
      .o_evt_link_up            (evt.link_up),
      .o_evt_link_down          (evt.link_down),
      .o_evt_retrain            (evt.retrain),
      .o_evt_train_fail         (evt.train_fail),
      .o_evt_lane_fail          (evt.lane_fail),
      .o_retrain_cause          (lt_retrain_cause),
      .i_sel_enable             (cfg.sel_enable),
      .o_sel_mode               (sel_mode),
      .i_dll_retrain_move       (dll_retrain_move),
      .i_rx_release_busy        (rx_release_busy),
      .i_pm_enable              (cfg.pm_enable),
      .i_pm_exit_blocks         (cfg.pm_exit_blocks),
      .i_pm_retrain             (pm_retrain),
      .o_pm_partner_support     (pm_partner_support),
      .o_pm_partner_blocks      (pm_partner_blocks)
  );

  hsd_dll_ctl u_dll_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_DLL_CTL]),
      .i_rx_word       (i_phy_rx_word),
      .i_rx_valid      (i_phy_rx_valid),
      .i_mon_word      (i_phy_mon_word),
      .o_data_code     (o_phy_data_code),
      .o_mon_code      (o_phy_mon_code),
      .i_min_width     (cfg.eye_min_width),
      .i_mismatch_limit(cfg.mismatch_limit),
      .i_lane_enable   (dll_lane_enable),
      .i_sweep_start   (dll_sweep_start),
      .o_sweep_done    (dll_sweep_done),
      .o_lane_pass     (dll_lane_pass),
      .i_track_en      (dll_track_en),
      .i_rx_good       (map_rx_good),
      .o_retrain_req   (dll_retrain_req),
      .o_eye_lo        (dll_eye_lo),
      .o_eye_hi        (dll_eye_hi),
      .o_retrain_move  (dll_retrain_move),
      .o_move_done     (dll_move_done),
      .o_move_fail     (dll_move_fail),
      .o_move_active   (move_active),
      .o_move_lane     (move_lane),
      .o_move_down     (move_down),
      .o_move_to_mon   (move_to_mon),
      .o_move_to_data  (move_to_data),
      .o_move_commit   (move_commit),
      .i_move_room_down(move_room_down),
      .i_move_room_up  (move_room_up),
      .i_pm_idle       (pm_rx_idle),
      .i_pm_catch_up   (pm_catch_up),
      .o_move_hold     (dll_move_hold),
      .o_move_urgent   (dll_move_urgent)
  );

  hsd_align u_align (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RST_ALIGN]),
      .i_test_enable      (i_test_mode),
      .i_rx_word          (i_phy_rx_word),
      .i_rx_valid         (i_phy_rx_valid),
      .i_search           (align_search),
      .i_lane_enable      (align_lane_enable),
      .o_lane_locked      (align_lane_locked),
      .o_lane_deskewed    (align_lane_deskewed),
      .o_done             (align_done),
      .o_module_skew      (align_module_skew),
      .o_module_skew_valid(align_module_skew_valid),
      .o_modules_apart    (align_modules_apart),
      .o_modules_in_range (align_modules_in_range),
      .o_word             (align_word),
      .o_marker           (align_marker),
      .i_mon_word         (i_phy_mon_word),
      .i_move_active      (move_active),
      .i_move_lane        (move_lane),
      .i_move_down        (move_down),
      .i_move_to_mon      (move_to_mon),
      .i_move_to_data     (move_to_data),
      .i_move_commit      (move_commit),
      .o_move_room_down   (move_room_down),
      .o_move_room_up     (move_room_up),
      .o_valid            (align_valid),
      .i_pm_idle          (pm_rx_idle),
      .i_pm_gate          (pm_rx_gate),
      .i_pm_wake          (pm_rx_wake),
      .i_pm_lanes         (pm_rx_lanes),
      .o_exit_comma       (pm_exit_comma),
      .o_exit_framed      (pm_exit_framed),
      .o_exit_marker      (pm_exit_marker),
      .o_exit_offset_err  (pm_exit_offset_err)
  );

  hsd_lane_map u_lane_map (
      .i_clk                (i_clk),
      .i_rst_n              (unit_rst_n[RST_LANE_MAP]),
      .i_load               (map_load),
      .i_tx_good            (map_tx_good),
      .i_rx_good            (map_rx_good),
      .i_tx_fec_request     (map_tx_fec_request),
      .i_rx_fec_request     (map_rx_fec_request),
      .i_tx_modules_in_range(map_tx_modules_in_range),
      .i_rx_modules_in_range(align_modules_in_range),
      .o_tx_ok              (map_tx_ok),
      .o_tx_half            (map_tx_half),
      .o_rx_ok              (map_rx_ok),
      .o_rx_half            (map_rx_half),
      .o_tx_map             (map_tx_map),
      .o_rx_map             (map_rx_map),
      .o_tx_fec             (map_tx_fec),
      .o_rx_fec             (map_rx_fec),
      .o_tx_parity_lane     (map_tx_parity_lane),
      .o_rx_parity_lane     (map_rx_parity_lane),
      .i_tx_pattern         (tx_lane_pattern),
      .i_tx_logical         (tx_logical_word),
      .i_tx_parity          (tx_parity_word),
      .i_tx_pattern_word    (tx_pattern_word),
      .o_phy_tx_word        (o_phy_tx_word),
      .i_rx_word            (align_word),
      .i_rx_marker          (align_marker),
      .o_rx_logical         (rx_logical_word),
      .o_rx_marker          (rx_logical_marker),
      .i_rx_valid           (align_valid),
      .o_rx_valid           (rx_logical_valid),
      .o_rx_parity          (rx_parity_word),
      .o_rx_parity_valid    (rx_parity_valid)
  );

  // ==========================================================================
  // Link layer
  // ==========================================================================

  hsd_tx u_tx (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_TX]),
      .i_wrr_weight      (cfg.wrr_weight),
      .i_pattern         (tx_pattern),
      .i_half            (map_tx_half),
      .i_link_clear      (link_clear),
      .i_egr_valid       (egr_valid),
      .i_egr_more        (egr_more),
      .i_egr_count       (egr_count),
      .i_egr_slots       (egr_slots),
      .o_egr_take        (egr_take),
      .o_egr_short       (egr_short),
      .i_rp_mode         (rp_mode),
      .i_rp_seq          (rp_seq),
      .i_rp_beat         (rp_beat),
      .i_rp_tags         (rp_tags),
      .o_beat_pre        (tx_beat_pre),
      .o_beat_pre_idx    (tx_beat_pre_idx),
      .o_new_beat_valid  (tx_new_beat_valid),
      .o_new_beat_idx    (tx_new_beat_idx),
      .o_new_beat        (tx_new_beat),
      .o_new_flit_end    (tx_new_flit_end),
      .o_new_flit_data   (tx_new_flit_data),
      .o_new_flit_tags   (tx_new_flit_tags),
      .i_ack_valid       (rx_ack_valid),
      .i_ack_seq         (rx_ack_seq),
      .i_nak_req         (rx_nak_req),
      .o_nak_sent        (tx_nak_sent),
      .i_cred_field      (cred_tx_field),
      .o_cred_field_taken(cred_tx_field_taken),
      .o_tx_logical      (tx_logical_word),
      .o_tx_pattern_word (tx_pattern_word),
      .o_tx_parity       (tx_parity_word),
      .o_tx_pattern      (tx_lane_pattern),
      .i_fec             (map_tx_fec),
      .i_parity_lane     (map_tx_parity_lane),
      .i_nak_sel         (rx_nak_sel),
      .i_link_active     (link_active),
      .i_tx_map          (map_tx_map),
      .i_pm_idle_req     (pm_tx_idle_req),
      .i_pm_exit_req     (pm_tx_exit_req),
      .i_pm_exit_blocks  (pm_partner_blocks),
      .o_pm_idle_start   (pm_tx_idle_start),
      .o_pm_exit_done    (pm_tx_exit_done),
      .o_hdr_sent        (tx_hdr_sent),
      .o_phy_tx_elec_idle(o_phy_tx_elec_idle),
      .i_hold            (dll_move_hold),
      .o_pm_flit_busy    (tx_pm_flit_busy),
      .i_test_enable     (i_test_mode)
  );

  hsd_rx u_rx (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_RX]),
      .i_word            (rx_logical_word),
      .i_marker          (rx_logical_marker),
      .i_half            (map_rx_half),
      .i_state           (lt_state),
      .i_link_clear      (link_clear),
      .i_nak_timeout     (cfg.nak_timeout),
      .i_burst_count     (cfg.crc_burst_count),
      .i_burst_window    (cfg.crc_burst_window),
      .o_chunk_valid     (ing_valid),
      .o_chunk_tag       (ing_tag),
      .o_chunk_short     (ing_short),
      .o_chunk           (ing_chunk),
      .o_hdr_valid       (rx_hdr_valid),
      .o_hdr_ack_valid   (rx_hdr_ack_valid),
      .o_hdr_ack         (rx_hdr_ack),
      .o_hdr_nak         (rx_hdr_nak),
      .o_cred_valid      (rx_cred_valid),
      .o_cred_field      (rx_cred_field),
      .o_ack_valid       (rx_ack_valid),
      .o_ack_seq         (rx_ack_seq),
      .o_nak_req         (rx_nak_req),
      .i_nak_sent        (tx_nak_sent),
      .o_framed          (rx_framed),
      .o_lost_lock       (rx_lost_lock),
      .o_crc_burst       (rx_crc_burst),
      .o_evt_crc_err     (evt.crc_err),
      .o_evt_proto_err   (evt.proto_err),
      .o_evt_marker_miss (evt.marker_miss),
      .i_sel_mode        (sel_mode),
      .o_nak_sel         (rx_nak_sel),
      .o_hdr_sel         (rx_hdr_sel),
      .o_release_busy    (rx_release_busy),
      .o_evt_sel_nak_sent(evt.sel_nak_sent),
      .o_evt_fallback    (evt.fallback),
      .i_valid           (rx_logical_valid),
      .i_pm_idle         (pm_rx_idle),
      .o_idle_flit       (rx_idle_flit),
      .o_ack_owed        (rx_ack_owed),
      .i_hdr_sent        (tx_hdr_sent),
      .o_partner_hold    (rx_partner_hold),
      .i_fec             (map_rx_fec),
      .i_parity          (rx_parity_word),
      .i_parity_valid    (rx_parity_valid),
      .i_map             (map_rx_map),
      .i_parity_lane     (map_rx_parity_lane),
      .o_fec_cnt         (rx_fec_cnt)
  );

  hsd_replay u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_REPLAY]),
      .i_link_clear      (link_clear),
      .i_link_active     (link_active),
      .i_replay_all      (rp_replay_all),
      .i_timeout         (cfg.replay_timeout),
      .o_mode            (rp_mode),
      .o_seq             (rp_seq),
      .o_beat            (rp_beat),
      .o_tags            (rp_tags),
      .i_beat_pre        (tx_beat_pre),
      .i_beat_pre_idx    (tx_beat_pre_idx),
      .i_new_beat_valid  (tx_new_beat_valid),
      .i_new_beat_idx    (tx_new_beat_idx),
      .i_new_beat        (tx_new_beat),
      .i_new_flit_end    (tx_new_flit_end),
      .i_new_flit_data   (tx_new_flit_data),
      .i_new_flit_tags   (tx_new_flit_tags),
      .i_hdr_valid       (rx_hdr_valid),
      .i_hdr_ack_valid   (rx_hdr_ack_valid),
      .i_hdr_ack         (rx_hdr_ack),
      .i_hdr_nak         (rx_hdr_nak),
      .o_timeout_burst   (rp_timeout_burst),
      .o_evt_nak_rcvd    (evt.nak_rcvd),
      .o_evt_replay      (evt.replay),
      .o_evt_timeout     (evt.replay_timeout),
      .i_sel_mode        (sel_mode),
      .i_hdr_sel         (rx_hdr_sel),
      .o_unacked_valid   (rp_unacked_valid),
      .o_unacked_count   (rp_unacked_count),
      .o_evt_sel_nak_rcvd(evt.sel_nak_rcvd),
      .o_evt_retransmit  (evt.retransmit),
      .i_pm_hold         (pm_tx_hold),
      .o_pm_busy         (rp_pm_busy),
      .o_pm_unacked      (rp_pm_unacked)
  );

  assign evt.nak_sent = tx_nak_sent;

  hsd_credit u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_CREDIT]),
      .i_link_clear    (link_clear),
      .i_pool_load     (pool_load),
      .i_partner_pool  (partner_pool),
      .i_req_valid     (cred_req_valid),
      .i_req_slots     (cred_req_slots),
      .o_gnt           (cred_gnt),
      .i_ret           (cred_ret),
      .o_tx_field      (cred_tx_field),
      .i_tx_field_taken(cred_tx_field_taken),
      .i_rx_field_valid(rx_cred_valid),
      .i_rx_field      (rx_cred_field),
      .o_avail         (cred_avail),
      .o_owed          (cred_owed)
  );

  // ==========================================================================
  // Low-power idle
  // ==========================================================================

  hsd_pm u_pm (
      .i_clk                (i_clk),
      .i_rst_n              (unit_rst_n[RST_PM]),
      .i_active             (link_active),
      .i_enable             (cfg.pm_enable),
      .i_partner_support    (pm_partner_support),
      .i_rx_framed          (rx_framed),
      .i_partner_exit_blocks(pm_partner_blocks),
      .i_own_exit_blocks    (cfg.pm_exit_blocks),
      .i_entry_time         (cfg.pm_entry_time),
      .i_refresh            (cfg.pm_refresh),
      .i_stay               (cfg.pm_stay),
      .i_sw_exit            (cfg.pm_sw_exit),
      .i_egr_valid          (egr_valid),
      .i_replay_busy        (rp_pm_busy),
      .i_unacked            (rp_pm_unacked),
      .i_flit_busy          (tx_pm_flit_busy),
      .i_own_hold           (dll_move_hold),
      .i_own_urgent         (dll_move_urgent),
      .i_partner_hold       (rx_partner_hold),
      .i_ack_owed           (rx_ack_owed),
      .i_nak_owed           (rx_nak_req),
      .i_cred_owed          (cred_owed),
      .o_tx_idle_req        (pm_tx_idle_req),
      .i_tx_idle_start      (pm_tx_idle_start),
      .o_tx_exit_req        (pm_tx_exit_req),
      .i_tx_exit_done       (pm_tx_exit_done),
      .o_tx_hold            (pm_tx_hold),
      .i_rx_idle_flit       (rx_idle_flit),
      .i_rx_map             (map_rx_map),
      .i_rx_half            (map_rx_half),
      .i_rx_fec             (map_rx_fec),
      .i_rx_parity_lane     (map_rx_parity_lane),
      .i_rx_valid           (align_valid),
      .i_phy_rx_elec_idle   (i_phy_rx_elec_idle),
      .o_phy_rx_low_power   (o_phy_rx_low_power),
      .o_rx_lanes           (pm_rx_lanes),
      .o_rx_idle            (pm_rx_idle),
      .o_rx_gate            (pm_rx_gate),
      .o_rx_wake            (pm_rx_wake),
      .i_exit_comma         (pm_exit_comma),
      .i_exit_framed        (pm_exit_framed),
      .i_exit_marker        (pm_exit_marker),
      .i_exit_offset_err    (pm_exit_offset_err),
      .o_dll_catch_up       (pm_catch_up),
      .o_retrain_req        (pm_retrain),
      .o_tx_state           (pm_tx_state),
      .o_rx_state           (pm_rx_state),
      .o_exit_cause         (pm_exit_cause),
      .o_evt_entry          (evt.pm_entry),
      .o_evt_exit           (evt.pm_exit),
      .o_evt_refresh        (evt.pm_refresh),
      .o_evt_false_wake     (evt.pm_false_wake),
      .o_evt_exit_fail      (evt.pm_exit_fail)
  );

  assign evt.pm_tx_idle = o_phy_tx_elec_idle[0];

  // ==========================================================================
  // Protocol units
  // ==========================================================================

  hsd_axi #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_USER_W(AXI_USER_W)
  ) u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_AXI]),
      .i_s_axi_awid    (i_s_axi_awid),
      .i_s_axi_awaddr  (i_s_axi_awaddr),
      .i_s_axi_awlen   (i_s_axi_awlen),
      .i_s_axi_awsize  (i_s_axi_awsize),
      .i_s_axi_awburst (i_s_axi_awburst),
      .i_s_axi_awlock  (i_s_axi_awlock),
      .i_s_axi_awcache (i_s_axi_awcache),
      .i_s_axi_awprot  (i_s_axi_awprot),
      .i_s_axi_awqos   (i_s_axi_awqos),
      .i_s_axi_awregion(i_s_axi_awregion),
      .i_s_axi_awuser  (i_s_axi_awuser),
      .i_s_axi_awvalid (i_s_axi_awvalid),
      .o_s_axi_awready (o_s_axi_awready),
      .i_s_axi_wdata   (i_s_axi_wdata),
      .i_s_axi_wstrb   (i_s_axi_wstrb),
      .i_s_axi_wlast   (i_s_axi_wlast),
      .i_s_axi_wvalid  (i_s_axi_wvalid),
      .o_s_axi_wready  (o_s_axi_wready),
      .o_s_axi_bid     (o_s_axi_bid),
      .o_s_axi_bresp   (o_s_axi_bresp),
      .o_s_axi_bvalid  (o_s_axi_bvalid),
      .i_s_axi_bready  (i_s_axi_bready),
      .i_s_axi_arid    (i_s_axi_arid),
      .i_s_axi_araddr  (i_s_axi_araddr),
      .i_s_axi_arlen   (i_s_axi_arlen),
      .i_s_axi_arsize  (i_s_axi_arsize),
      .i_s_axi_arburst (i_s_axi_arburst),
      .i_s_axi_arlock  (i_s_axi_arlock),
      .i_s_axi_arcache (i_s_axi_arcache),
      .i_s_axi_arprot  (i_s_axi_arprot),
      .i_s_axi_arqos   (i_s_axi_arqos),
      .i_s_axi_arregion(i_s_axi_arregion),
      .i_s_axi_aruser  (i_s_axi_aruser),
      .i_s_axi_arvalid (i_s_axi_arvalid),
      .o_s_axi_arready (o_s_axi_arready),
      .o_s_axi_rid     (o_s_axi_rid),
      .o_s_axi_rdata   (o_s_axi_rdata),
      .o_s_axi_rresp   (o_s_axi_rresp),
      .o_s_axi_rlast   (o_s_axi_rlast),
      .o_s_axi_rvalid  (o_s_axi_rvalid),
      .i_s_axi_rready  (i_s_axi_rready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awlock  (o_m_axi_awlock),
      .o_m_axi_awcache (o_m_axi_awcache),
      .o_m_axi_awprot  (o_m_axi_awprot),
      .o_m_axi_awqos   (o_m_axi_awqos),
      .o_m_axi_awregion(o_m_axi_awregion),
      .o_m_axi_awuser  (o_m_axi_awuser),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arlock  (o_m_axi_arlock),
      .o_m_axi_arcache (o_m_axi_arcache),
      .o_m_axi_arprot  (o_m_axi_arprot),
      .o_m_axi_arqos   (o_m_axi_arqos),
      .o_m_axi_arregion(o_m_axi_arregion),
      .o_m_axi_aruser  (o_m_axi_aruser),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .i_link_up       (link_up),
      .i_link_active   (link_active),
      .i_link_clear    (link_clear),
      .o_egr_valid     (egr_valid[PROTO_AXI]),
      .o_egr_more      (egr_more[PROTO_AXI]),
      .o_egr_count     (egr_count[PROTO_AXI]),
      .o_egr_slots     (egr_slots[PROTO_AXI]),
      .i_egr_take      (egr_take[PROTO_AXI]),
      .i_egr_short     (egr_short),
      .i_ing_valid     (ing_valid),
      .i_ing_tag       (ing_tag),
      .i_ing_short     (ing_short),
      .i_ing_chunk     (ing_chunk),
      .o_cred_req_valid(cred_req_valid[CLS_AXI_RD:CLS_AXI_WR]),
      .o_cred_req_slots(cred_req_slots[CLS_AXI_RD:CLS_AXI_WR]),
      .i_cred_gnt      (cred_gnt[CLS_AXI_RD:CLS_AXI_WR]),
      .o_cred_ret      (cred_ret[CLS_AXI_RD:CLS_AXI_WR]),
      .o_evt_discard   (evt.axi_discard)
  );

  hsd_msg u_msg (
      .i_clk                  (i_clk),
      .i_rst_n                (unit_rst_n[RST_MSG]),
      .i_msg_tx_valid         (i_msg_tx_valid),
      .i_msg_tx_class         (i_msg_tx_class),
      .i_msg_tx_data          (i_msg_tx_data),
      .o_msg_tx_credit        (o_msg_tx_credit),
      .o_msg_rx_valid         (o_msg_rx_valid),
      .o_msg_rx_class         (o_msg_rx_class),
      .o_msg_rx_data          (o_msg_rx_data),
      .i_msg_rx_credit        (i_msg_rx_credit),
      .i_st_tx_tvalid         (i_st_tx_tvalid),
      .o_st_tx_tready         (o_st_tx_tready),
      .i_st_tx_tdata          (i_st_tx_tdata),
      .i_st_tx_tkeep          (i_st_tx_tkeep),
      .i_st_tx_tlast          (i_st_tx_tlast),
      .o_st_rx_tvalid         (o_st_rx_tvalid),
      .i_st_rx_tready         (i_st_rx_tready),
      .o_st_rx_tdata          (o_st_rx_tdata),
      .o_st_rx_tkeep          (o_st_rx_tkeep),
      .o_st_rx_tlast          (o_st_rx_tlast),
      .i_link_up              (link_up),
      .i_link_active          (link_active),
      .i_link_clear           (link_clear),
      .o_egr_valid            (egr_valid[PROTO_STREAM:PROTO_MSG]),
      .o_egr_more             (egr_more[PROTO_STREAM:PROTO_MSG]),
      .o_egr_count            (egr_count[PROTO_STREAM:PROTO_MSG]),
      .o_egr_slots            (egr_slots[PROTO_STREAM:PROTO_MSG]),
      .i_egr_take             (egr_take[PROTO_STREAM:PROTO_MSG]),
      .i_egr_short            (egr_short),
      .i_ing_valid            (ing_valid),
      .i_ing_tag              (ing_tag),
      .i_ing_short            (ing_short),
      .i_ing_chunk            (ing_chunk),
      .o_cred_req_valid       (cred_req_valid[CLS_STREAM:CLS_MSG0]),
      .o_cred_req_slots       (cred_req_slots[CLS_STREAM:CLS_MSG0]),
      .i_cred_gnt             (cred_gnt[CLS_STREAM:CLS_MSG0]),
      .o_cred_ret             (cred_ret[CLS_STREAM:CLS_MSG0]),
      .o_evt_msg_tx_discard   (evt.msg_tx_discard),
      .o_evt_msg_rx_discard   (evt.msg_rx_discard),
      .o_evt_stream_tx_discard(evt.stream_tx_discard),
      .o_evt_stream_rx_discard(evt.stream_rx_discard)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  hsd_csr u_csr (
      .i_clk                (i_clk),
      .i_rst_n              (unit_rst_n[RST_CSR]),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .i_apb_pprot          (i_apb_pprot),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pready         (o_apb_pready),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_irq                (o_irq),
      .o_cfg                (cfg),
      .i_evt                (evt),
      .i_state              (lt_state),
      .i_retrain_cause      (lt_retrain_cause),
      .i_link_up            (link_up),
      .i_tx_half            (map_tx_half),
      .i_rx_half            (map_rx_half),
      .i_tx_map             (map_tx_map),
      .i_rx_map             (map_rx_map),
      .i_tx_modules         (map_tx_ok),
      .i_rx_modules         (map_rx_ok),
      .i_clk_good           (i_phy_clk_good),
      .i_lane_pass          (dll_lane_pass),
      .i_lane_locked        (align_lane_locked),
      .i_lane_deskewed      (align_lane_deskewed),
      .i_data_code          (o_phy_data_code),
      .i_mon_code           (o_phy_mon_code),
      .i_eye_lo             (dll_eye_lo),
      .i_eye_hi             (dll_eye_hi),
      .i_cred_avail         (cred_avail),
      .o_rreq_valid         (sb_rreq_valid),
      .o_rreq_payload       (sb_rreq_payload),
      .i_rreq_ready         (sb_rreq_ready),
      .i_rrsp_valid         (sb_rrsp_valid),
      .i_rrsp_payload       (sb_rrsp_payload),
      .i_rreq_fail          (sb_rreq_fail),
      .i_rind_valid         (sb_rind_valid),
      .i_rind_payload       (sb_rind_payload),
      .o_rind_rsp_valid     (sb_rind_rsp_valid),
      .o_rind_rsp_payload   (sb_rind_rsp_payload),
      .i_sel_mode           (sel_mode),
      .i_unacked_valid      (rp_unacked_valid),
      .i_unacked_count      (rp_unacked_count),
      .i_move_done          (dll_move_done),
      .i_move_fail          (dll_move_fail),
      .i_pm_tx_state        (pm_tx_state),
      .i_pm_rx_state        (pm_rx_state),
      .i_pm_exit_cause      (pm_exit_cause),
      .i_pm_partner_support (pm_partner_support),
      .i_pm_partner_blocks  (pm_partner_blocks),
      .i_pm_hold            (dll_move_hold),
      .i_pm_partner_hold    (rx_partner_hold),
      .i_pm_hold_urgent     (dll_move_urgent),
      .i_fec_cnt            (rx_fec_cnt),
      .i_tx_fec             (map_tx_fec),
      .i_rx_fec             (map_rx_fec),
      .i_partner_fec_request(map_tx_fec_request),
      .i_tx_parity_lane     (map_tx_parity_lane),
      .i_rx_parity_lane     (map_rx_parity_lane),
      .i_module_skew        (align_module_skew),
      .i_module_skew_valid  (align_module_skew_valid),
      .i_module_skew_apart  (align_modules_apart)
  );

endmodule
