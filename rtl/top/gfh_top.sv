// Gascoyne-FH fronthaul block, one 25GbE port to the radio ports of two carriers.
module gfh_top
  import gfh_pkg::*;
(
    // CLOCKS AND RESETS
    input logic i_clk,
    input logic i_rst_n,
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    // MAC RX
    input logic                  i_mac_rx_tvalid,
    input logic [     MAC_W-1:0] i_mac_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_mac_rx_tkeep,
    input logic                  i_mac_rx_tlast,
    input logic                  i_mac_rx_tuser,

    // MAC TX
    output logic                  o_mac_tx_tvalid,
    output logic [     MAC_W-1:0] o_mac_tx_tdata,
    output logic [MAC_KEEP_W-1:0] o_mac_tx_tkeep,
    output logic                  o_mac_tx_tlast,
    output logic                  o_mac_tx_tuser,
    input  logic                  i_mac_tx_tready,

    // RADIO TX, DOWNLINK
    output logic                    o_rtx_tvalid,
    output logic [      BEAT_W-1:0] o_rtx_tdata,
    output logic                    o_rtx_tlast,
    output logic [RADIO_USER_W-1:0] o_rtx_tuser,
    input  logic                    i_rtx_tready,

    // RADIO RX, UPLINK
    input  logic                    i_rrx_tvalid,
    input  logic [      BEAT_W-1:0] i_rrx_tdata,
    input  logic                    i_rrx_tlast,
    input  logic [RADIO_USER_W-1:0] i_rrx_tuser,
    output logic                    o_rrx_tready,

    // RADIO TIMING
    output logic              o_sym_strobe,
    output logic [SLOT_W-1:0] o_sym_slot,
    output logic [ SYM_W-1:0] o_sym_num,

    // TIMING
    input logic        i_pps,
    input logic [95:0] i_tod,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic o_irq
);

  // SHARED STATE
  tb_state_t                                                    tb;
  cfg_t                                                         cfg;
  car_cfg_sched_t [    NCARRIER-1:0]                            car;
  logic           [    NCARRIER-1:0]                            car_load;

  // COUNTER AND INTERRUPT EVENTS
  cnt_inc_t                                                     cnt_tb;
  cnt_inc_t                                                     cnt_ing;
  cnt_inc_t                                                     cnt_dst;
  cnt_inc_t                                                     cnt_ust;
  cnt_inc_t                                                     cnt_jb;
  cnt_inc_t                                                     cnt_play;
  cnt_inc_t                                                     cnt_cap;
  cnt_inc_t                                                     cnt_txs;
  cnt_inc_t                                                     cnt_egr;
  cnt_inc_t                                                     cnt_all;
  logic           [       IRQ_W-1:0]                            irq_tb;
  logic           [       IRQ_W-1:0]                            irq_ing;
  logic           [       IRQ_W-1:0]                            irq_dst;
  logic           [       IRQ_W-1:0]                            irq_ust;
  logic           [       IRQ_W-1:0]                            irq_dws;
  logic           [       IRQ_W-1:0]                            irq_uws;
  logic           [       IRQ_W-1:0]                            irq_play;
  logic           [       IRQ_W-1:0]                            irq_txs;
  logic           [       IRQ_W-1:0]                            irq_egr;
  logic           [       IRQ_W-1:0]                            irq_all;

  // C-PLANE RECORDS
  logic                                                         cp_valid;
  logic                                                         cp_ul;
  cplane_rec_t                                                  cp_rec;

  // DL U-PLANE PAYLOAD AND WORDS
  logic                                                         up_valid;
  logic           [       MAC_W-1:0]                            up_data;
  logic           [             3:0]                            up_bytes;
  logic                                                         up_first;
  logic                                                         up_last;
  logic           [    STREAM_W-1:0]                            up_stream;
  sym_idx_t                                                     up_sym_idx;
  logic           [       PRB_W-1:0]                            up_start_prb;
  logic           [      NPRB_W-1:0]                            up_num_prb;
  logic           [     WIDTH_W-1:0]                            up_width;
  time_t                                                        up_arrival;
  logic                                                         up_ready;
  logic                                                         exp_ovf;
  logic           [    STREAM_W-1:0]                            exp_ovf_stream;
  logic                                                         du_valid;
  dl_uword_t                                                    du_word;
  logic                                                         du_ready;

  // DL SECTION TABLE PORTS
  slot_idx_t                                                    dl_cons_slot;
  logic                                                         dl_cons_valid;
  logic           [       SYM_W-1:0]                            dl_open_sym;
  logic                                                         dl_sect_hold;
  logic           [     NSTREAM-1:0]                            dl_sect_busy;
  logic                                                         dl_lk_req;
  logic           [       CAR_W-1:0]                            dl_lk_carrier;
  slot_idx_t                                                    dl_lk_slot;
  logic           [       SYM_W-1:0]                            dl_lk_sym;
  logic           [       PRB_W-1:0]                            dl_lk_prb;
  sect_entry_t    [      NLAYER-1:0]                            dl_lk_entry;
  logic                                                         dl_ls_req;
  logic           [       CAR_W-1:0]                            dl_ls_carrier;
  slot_idx_t                                                    dl_ls_slot;
  logic           [       SYM_W-1:0]                            dl_ls_sym;
  logic           [      NLAYER-1:0][     NPRB_W-1:0]           dl_ls_alloc;

  // JITTER BUFFER PORTS
  sym_idx_t                                                     jb_head_sym;
  logic                                                         jb_head_valid;
  logic                                                         jb_release;
  logic                                                         jb_rebase;
  sym_idx_t                                                     jb_rebase_sym;
  logic                                                         jb_rd_req;
  logic           [       CAR_W-1:0]                            jb_rd_carrier;
  logic           [       PRB_W-1:0]                            jb_rd_prb;
  logic           [             1:0]                            jb_rd_word;
  logic           [      NLAYER-1:0][     BEAT_W-1:0]           jb_rd_data;
  logic           [      NLAYER-1:0]                            jb_rd_vbit;

  // WEIGHT STORE PORTS
  logic                                                         dws_rd_req;
  logic           [       CAR_W-1:0]                            dws_rd_carrier;
  logic           [      BEAM_W-1:0]                            dws_rd_beam;
  logic           [WEIGHT_ROW_W-1:0]                            dws_rd_row;
  logic                                                         dws_boundary;
  slot_idx_t                                                    dws_boundary_slot;
  logic                                                         uws_rd_req;
  logic           [       CAR_W-1:0]                            uws_rd_carrier;
  logic           [      BEAM_W-1:0]                            uws_rd_beam;
  logic           [WEIGHT_ROW_W-1:0]                            uws_rd_row;
  logic                                                         uws_boundary;
  slot_idx_t                                                    uws_boundary_slot;
  logic                                                         dws_apb_req;
  logic                                                         uws_apb_req;
  logic                                                         ws_apb_write;
  logic           [       CAR_W-1:0]                            ws_apb_carrier;
  logic           [      BEAM_W-1:0]                            ws_apb_beam;
  logic           [       ANT_W-1:0]                            ws_apb_ant;
  logic           [            31:0]                            ws_apb_wdata;
  logic                                                         dws_apb_ack;
  logic                                                         uws_apb_ack;
  logic           [            31:0]                            dws_apb_rdata;
  logic           [            31:0]                            uws_apb_rdata;
  logic                                                         dws_commit_req;
  logic                                                         uws_commit_req;
  slot_idx_t                                                    ws_commit_slot;
  logic                                                         dws_commit_pending;
  logic                                                         uws_commit_pending;
  logic                                                         dws_late;
  logic                                                         uws_late;

  // DL BEAMFORMER
  logic                                                         bf_in_valid;
  logic           [      NLAYER-1:0][       RE_W-1:0]           bf_in_x;
  logic           [      NLAYER-1:0][RE_PER_BEAT-1:0][RE_W-1:0] bf_in_w;
  logic           [  RADIO_USER_W:0]                            bf_in_user;
  logic                                                         bf_out_valid;
  logic           [ RE_PER_BEAT-1:0][       RE_W-1:0]           bf_out_y;
  logic           [  RADIO_USER_W:0]                            bf_out_user;

  // UL SECTION TABLE PORTS
  slot_idx_t                                                    ul_cons_slot;
  logic           [       SYM_W-1:0]                            ul_open_sym;
  logic                                                         ul_cons_valid;
  logic                                                         ul_lk_req;
  logic           [       CAR_W-1:0]                            ul_lk_carrier;
  slot_idx_t                                                    ul_lk_slot;
  logic           [       SYM_W-1:0]                            ul_lk_sym;
  logic           [       PRB_W-1:0]                            ul_lk_prb;
  sect_entry_t    [      NLAYER-1:0]                            ul_lk_entry;
  logic                                                         ul_list_req;
  logic           [    STREAM_W-1:0]                            ul_list_stream;
  slot_idx_t                                                    ul_list_slot;
  logic           [       SYM_W-1:0]                            ul_list_sym;
  logic           [             5:0]                            ul_list_idx;
  ul_sect_t                                                     ul_list_sect;
  logic           [             6:0]                            ul_list_count;
  logic                                                         ul_list_hold;

  // UL COMBINER
  logic                                                         cb_in_valid;
  logic                                                         cb_in_first;
  logic           [ RE_PER_BEAT-1:0][       RE_W-1:0]           cb_in_x;
  logic           [ RE_PER_BEAT-1:0][     NLAYER-1:0][RE_W-1:0] cb_in_w;
  logic           [  RADIO_USER_W:0]                            cb_in_user;
  logic                                                         cb_out_valid;
  logic           [      NLAYER-1:0][       RE_W-1:0]           cb_out_y;
  logic           [  RADIO_USER_W:0]                            cb_out_user;

  // UL CAPTURE TO SCHEDULER AND EGRESS
  logic                                                         cap_start;
  logic           [       CAR_W-1:0]                            cap_start_carrier;
  sym_idx_t                                                     cap_start_sym;
  cap_cfg_t                                                     cap_start_cfg;
  half_prbs_t     [    NCARRIER-1:0]                            cap_progress;
  half_syms_t     [    NCARRIER-1:0]                            cap_progress_sym;
  logic                                                         cap_flush;
  logic                                                         buf_req;
  logic           [    STREAM_W-1:0]                            buf_stream;
  logic                                                         buf_parity;
  logic           [       PRB_W-1:0]                            buf_prb;
  logic           [             2:0]                            buf_word;
  logic                                                         buf_gnt;
  logic           [       MAC_W-1:0]                            buf_data;

  // SCHEDULER TO EGRESS
  logic                                                         grant_valid;
  ul_grant_t                                                    grant;
  logic                                                         grant_ready;
  logic           [             1:0]                            departed_beats;
  logic                                                         rel_drop;
  logic           [ FRAME_LEN_W-1:0]                            rel_drop_beats;
  logic           [   FRAME_LEN_W:0]                            store_free;

  // TIME BASE
  gfh_time_base u_time_base (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pps       (i_pps),
      .i_tod       (i_tod),
      .o_tb        (tb),
      .o_sym_strobe(o_sym_strobe),
      .o_sym_slot  (o_sym_slot),
      .o_sym_num   (o_sym_num),
      .o_cnt_inc   (cnt_tb),
      .o_irq_evt   (irq_tb)
  );

  // CSR
  gfh_csr u_csr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_prdata            (o_prdata),
      .o_pready            (o_pready),
      .o_pslverr           (o_pslverr),
      .i_tb                (tb),
      .o_cfg               (cfg),
      .o_car               (car),
      .o_car_load          (car_load),
      .o_dws_req           (dws_apb_req),
      .o_uws_req           (uws_apb_req),
      .o_ws_write          (ws_apb_write),
      .o_ws_carrier        (ws_apb_carrier),
      .o_ws_beam           (ws_apb_beam),
      .o_ws_ant            (ws_apb_ant),
      .o_ws_wdata          (ws_apb_wdata),
      .i_dws_ack           (dws_apb_ack),
      .i_uws_ack           (uws_apb_ack),
      .i_dws_rdata         (dws_apb_rdata),
      .i_uws_rdata         (uws_apb_rdata),
      .o_dws_commit_req    (dws_commit_req),
      .o_uws_commit_req    (uws_commit_req),
      .o_ws_commit_slot    (ws_commit_slot),
      .i_dws_commit_pending(dws_commit_pending),
      .i_uws_commit_pending(uws_commit_pending),
      .i_cnt_inc           (cnt_all),
      .i_irq_evt           (irq_all),
      .o_irq               (o_irq)
  );

  // INGRESS
  gfh_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_mac_clk       (i_mac_clk),
      .i_mac_rst_n     (i_mac_rst_n),
      .i_mac_rx_tvalid (i_mac_rx_tvalid),
      .i_mac_rx_tdata  (i_mac_rx_tdata),
      .i_mac_rx_tkeep  (i_mac_rx_tkeep),
      .i_mac_rx_tlast  (i_mac_rx_tlast),
      .i_mac_rx_tuser  (i_mac_rx_tuser),
      .i_tb            (tb),
      .i_cfg           (cfg),
      .i_car           (car),
      .o_cp_valid      (cp_valid),
      .o_cp_ul         (cp_ul),
      .o_cp_rec        (cp_rec),
      .o_up_valid      (up_valid),
      .o_up_data       (up_data),
      .o_up_bytes      (up_bytes),
      .o_up_first      (up_first),
      .o_up_last       (up_last),
      .o_up_stream     (up_stream),
      .o_up_sym_idx    (up_sym_idx),
      .o_up_start_prb  (up_start_prb),
      .o_up_num_prb    (up_num_prb),
      .o_up_width      (up_width),
      .o_up_arrival    (up_arrival),
      .i_up_ready      (up_ready),
      .i_exp_ovf       (exp_ovf),
      .i_exp_ovf_stream(exp_ovf_stream),
      .o_cnt_inc       (cnt_ing),
      .o_irq_evt       (irq_ing)
  );

  // BFP DECOMPRESSOR
  gfh_bfp_decomp u_bfp_decomp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (up_valid),
      .i_data          (up_data),
      .i_bytes         (up_bytes),
      .i_first         (up_first),
      .i_last          (up_last),
      .i_stream        (up_stream),
      .i_sym_idx       (up_sym_idx),
      .i_start_prb     (up_start_prb),
      .i_num_prb       (up_num_prb),
      .i_width         (up_width),
      .i_arrival       (up_arrival),
      .o_ready         (up_ready),
      .o_valid         (du_valid),
      .o_word          (du_word),
      .i_ready         (du_ready),
      .o_exp_ovf       (exp_ovf),
      .o_exp_ovf_stream(exp_ovf_stream)
  );

  // DL SECTION TABLE
  gfh_sect_table #(
      .UL(1'b0)
  ) u_dl_sect_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tb         (tb),
      .i_cfg        (cfg),
      .i_car        (car),
      .i_car_load   (car_load),
      .i_rec_valid  (cp_valid && !cp_ul),
      .i_rec        (cp_rec),
      .i_cons_valid (dl_cons_valid),
      .i_cons_slot  (dl_cons_slot),
      .i_open_sym   (dl_open_sym),
      .i_hold       (dl_sect_hold),
      .o_busy       (dl_sect_busy),
      .i_lk_req     (dl_lk_req),
      .i_lk_carrier (dl_lk_carrier),
      .i_lk_slot    (dl_lk_slot),
      .i_lk_sym     (dl_lk_sym),
      .i_lk_prb     (dl_lk_prb),
      .o_lk_entry   (dl_lk_entry),
      .i_ls_req     (dl_ls_req),
      .i_ls_carrier (dl_ls_carrier),
      .i_ls_slot    (dl_ls_slot),
      .i_ls_sym     (dl_ls_sym),
      .o_ls_alloc   (dl_ls_alloc),
      .i_list_req   (1'b0),
      .i_list_stream('0),
      .i_list_slot  ('0),
      .i_list_sym   ('0),
      .i_list_idx   ('0),
      .o_list_sect  (),
      .o_list_count (),
      .i_list_hold  (1'b0),
      .o_cnt_inc    (cnt_dst),
      .o_irq_evt    (irq_dst)
  );

  // DL JITTER BUFFER
  gfh_dl_jb u_dl_jb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tb        (tb),
      .i_cfg       (cfg),
      .i_wr_valid  (du_valid),
      .i_wr        (du_word),
      .o_wr_ready  (du_ready),
      .o_head_valid(jb_head_valid),
      .o_head_sym  (jb_head_sym),
      .i_release   (jb_release),
      .i_rebase    (jb_rebase),
      .i_rebase_sym(jb_rebase_sym),
      .i_rd_req    (jb_rd_req),
      .i_rd_carrier(jb_rd_carrier),
      .i_rd_prb    (jb_rd_prb),
      .i_rd_word   (jb_rd_word),
      .o_rd_data   (jb_rd_data),
      .o_rd_vbit   (jb_rd_vbit),
      .o_cnt_inc   (cnt_jb)
  );

  // DL BEAM WEIGHT STORE
  gfh_weight_store #(
      .BOUNDARY_LAT(PLAYOUT_BOUNDARY_LAT)
  ) u_dl_weights (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_req        (dws_rd_req),
      .i_rd_carrier    (dws_rd_carrier),
      .i_rd_beam       (dws_rd_beam),
      .o_rd_row        (dws_rd_row),
      .i_boundary      (dws_boundary),
      .i_boundary_slot (dws_boundary_slot),
      .i_apb_req       (dws_apb_req),
      .i_apb_write     (ws_apb_write),
      .i_apb_carrier   (ws_apb_carrier),
      .i_apb_beam      (ws_apb_beam),
      .i_apb_ant       (ws_apb_ant),
      .i_apb_wdata     (ws_apb_wdata),
      .o_apb_ack       (dws_apb_ack),
      .o_apb_rdata     (dws_apb_rdata),
      .i_commit_req    (dws_commit_req),
      .i_commit_slot   (ws_commit_slot),
      .o_commit_pending(dws_commit_pending),
      .o_late_evt      (dws_late)
  );

  // DL BEAMFORMER
  gfh_dl_beamformer u_dl_beamformer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(bf_in_valid),
      .i_x    (bf_in_x),
      .i_w    (bf_in_w),
      .i_user (bf_in_user),
      .o_valid(bf_out_valid),
      .o_y    (bf_out_y),
      .o_user (bf_out_user)
  );

  // PLAY-OUT SCHEDULER
  gfh_playout u_playout (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tb              (tb),
      .i_cfg             (cfg),
      .i_car             (car),
      .o_cons_valid      (dl_cons_valid),
      .o_cons_slot       (dl_cons_slot),
      .o_open_sym        (dl_open_sym),
      .o_sect_hold       (dl_sect_hold),
      .i_sect_busy       (dl_sect_busy),
      .o_lk_req          (dl_lk_req),
      .o_lk_carrier      (dl_lk_carrier),
      .o_lk_slot         (dl_lk_slot),
      .o_lk_sym          (dl_lk_sym),
      .o_lk_prb          (dl_lk_prb),
      .i_lk_entry        (dl_lk_entry),
      .o_ls_req          (dl_ls_req),
      .o_ls_carrier      (dl_ls_carrier),
      .o_ls_slot         (dl_ls_slot),
      .o_ls_sym          (dl_ls_sym),
      .i_ls_alloc        (dl_ls_alloc),
      .i_head_valid      (jb_head_valid),
      .i_head_sym        (jb_head_sym),
      .o_release         (jb_release),
      .o_rebase          (jb_rebase),
      .o_rebase_sym      (jb_rebase_sym),
      .o_rd_req          (jb_rd_req),
      .o_rd_carrier      (jb_rd_carrier),
      .o_rd_prb          (jb_rd_prb),
      .o_rd_word         (jb_rd_word),
      .i_rd_data         (jb_rd_data),
      .i_rd_vbit         (jb_rd_vbit),
      .o_ws_req          (dws_rd_req),
      .o_ws_carrier      (dws_rd_carrier),
      .o_ws_beam         (dws_rd_beam),
      .i_ws_row          (dws_rd_row),
      .o_ws_boundary     (dws_boundary),
      .o_ws_boundary_slot(dws_boundary_slot),
      .o_bf_valid        (bf_in_valid),
      .o_bf_x            (bf_in_x),
      .o_bf_w            (bf_in_w),
      .o_bf_user         (bf_in_user),
      .i_bf_valid        (bf_out_valid),
      .i_bf_y            (bf_out_y),
      .i_bf_user         (bf_out_user),
      .o_rtx_tvalid      (o_rtx_tvalid),
      .o_rtx_tdata       (o_rtx_tdata),
      .o_rtx_tlast       (o_rtx_tlast),
      .o_rtx_tuser       (o_rtx_tuser),
      .i_rtx_tready      (i_rtx_tready),
      .o_cnt_inc         (cnt_play),
      .o_irq_evt         (irq_play)
  );

  // UL SECTION TABLE
  gfh_sect_table #(
      .UL(1'b1)
  ) u_ul_sect_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tb         (tb),
      .i_cfg        (cfg),
      .i_car        (car),
      .i_car_load   (car_load),
      .i_rec_valid  (cp_valid && cp_ul),
      .i_rec        (cp_rec),
      .i_cons_valid (ul_cons_valid),
      .i_cons_slot  (ul_cons_slot),
      .i_open_sym   (ul_open_sym),
      .i_hold       (1'b0),
      .o_busy       (),
      .i_lk_req     (ul_lk_req),
      .i_lk_carrier (ul_lk_carrier),
      .i_lk_slot    (ul_lk_slot),
      .i_lk_sym     (ul_lk_sym),
      .i_lk_prb     (ul_lk_prb),
      .o_lk_entry   (ul_lk_entry),
      .i_ls_req     (1'b0),
      .i_ls_carrier ('0),
      .i_ls_slot    ('0),
      .i_ls_sym     ('0),
      .o_ls_alloc   (),
      .i_list_req   (ul_list_req),
      .i_list_stream(ul_list_stream),
      .i_list_slot  (ul_list_slot),
      .i_list_sym   (ul_list_sym),
      .i_list_idx   (ul_list_idx),
      .o_list_sect  (ul_list_sect),
      .o_list_count (ul_list_count),
      .i_list_hold  (ul_list_hold),
      .o_cnt_inc    (cnt_ust),
      .o_irq_evt    (irq_ust)
  );

  // UL BEAM WEIGHT STORE
  gfh_weight_store #(
      .BOUNDARY_LAT(CAPTURE_BOUNDARY_LAT)
  ) u_ul_weights (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_req        (uws_rd_req),
      .i_rd_carrier    (uws_rd_carrier),
      .i_rd_beam       (uws_rd_beam),
      .o_rd_row        (uws_rd_row),
      .i_boundary      (uws_boundary),
      .i_boundary_slot (uws_boundary_slot),
      .i_apb_req       (uws_apb_req),
      .i_apb_write     (ws_apb_write),
      .i_apb_carrier   (ws_apb_carrier),
      .i_apb_beam      (ws_apb_beam),
      .i_apb_ant       (ws_apb_ant),
      .i_apb_wdata     (ws_apb_wdata),
      .o_apb_ack       (uws_apb_ack),
      .o_apb_rdata     (uws_apb_rdata),
      .i_commit_req    (uws_commit_req),
      .i_commit_slot   (ws_commit_slot),
      .o_commit_pending(uws_commit_pending),
      .o_late_evt      (uws_late)
  );

  // UL COMBINER
  gfh_ul_combiner u_ul_combiner (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cb_in_valid),
      .i_first(cb_in_first),
      .i_x    (cb_in_x),
      .i_w    (cb_in_w),
      .i_user (cb_in_user),
      .o_valid(cb_out_valid),
      .o_y    (cb_out_y),
      .o_user (cb_out_user)
  );

  // UL CAPTURE AND COMPRESSOR
  gfh_ul_capture u_ul_capture (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tb               (tb),
      .i_car              (car),
      .i_jumbo            (cfg.jumbo),
      .i_vlan_en          (cfg.vlan_en),
      .i_rrx_tvalid       (i_rrx_tvalid),
      .i_rrx_tdata        (i_rrx_tdata),
      .i_rrx_tlast        (i_rrx_tlast),
      .i_rrx_tuser        (i_rrx_tuser),
      .o_rrx_tready       (o_rrx_tready),
      .o_cons_valid       (ul_cons_valid),
      .o_cons_slot        (ul_cons_slot),
      .o_open_sym         (ul_open_sym),
      .o_lk_req           (ul_lk_req),
      .o_lk_carrier       (ul_lk_carrier),
      .o_lk_slot          (ul_lk_slot),
      .o_lk_sym           (ul_lk_sym),
      .o_lk_prb           (ul_lk_prb),
      .i_lk_entry         (ul_lk_entry),
      .o_ws_req           (uws_rd_req),
      .o_ws_carrier       (uws_rd_carrier),
      .o_ws_beam          (uws_rd_beam),
      .i_ws_row           (uws_rd_row),
      .o_ws_boundary      (uws_boundary),
      .o_ws_boundary_slot (uws_boundary_slot),
      .o_cb_valid         (cb_in_valid),
      .o_cb_first         (cb_in_first),
      .o_cb_x             (cb_in_x),
      .o_cb_w             (cb_in_w),
      .o_cb_user          (cb_in_user),
      .i_cb_valid         (cb_out_valid),
      .i_cb_y             (cb_out_y),
      .i_cb_user          (cb_out_user),
      .o_cap_start        (cap_start),
      .o_cap_start_carrier(cap_start_carrier),
      .o_cap_start_sym    (cap_start_sym),
      .o_cap_start_cfg    (cap_start_cfg),
      .o_progress         (cap_progress),
      .o_progress_sym     (cap_progress_sym),
      .o_flush            (cap_flush),
      .i_buf_req          (buf_req),
      .i_buf_stream       (buf_stream),
      .i_buf_parity       (buf_parity),
      .i_buf_prb          (buf_prb),
      .i_buf_word         (buf_word),
      .o_buf_gnt          (buf_gnt),
      .o_buf_data         (buf_data),
      .o_cnt_inc          (cnt_cap)
  );

  // TRANSMIT SCHEDULER
  gfh_tx_sched u_tx_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tb               (tb),
      .i_cfg              (cfg),
      .i_cap_start        (cap_start),
      .i_cap_start_carrier(cap_start_carrier),
      .i_cap_start_sym    (cap_start_sym),
      .i_cap_start_cfg    (cap_start_cfg),
      .i_progress         (cap_progress),
      .i_progress_sym     (cap_progress_sym),
      .i_flush            (cap_flush),
      .o_list_req         (ul_list_req),
      .o_list_stream      (ul_list_stream),
      .o_list_slot        (ul_list_slot),
      .o_list_sym         (ul_list_sym),
      .o_list_idx         (ul_list_idx),
      .i_list_sect        (ul_list_sect),
      .i_list_count       (ul_list_count),
      .o_list_hold        (ul_list_hold),
      .o_grant_valid      (grant_valid),
      .o_grant            (grant),
      .i_grant_ready      (grant_ready),
      .i_departed_beats   (departed_beats),
      .i_rel_drop         (rel_drop),
      .i_rel_drop_beats   (rel_drop_beats),
      .i_store_free       (store_free),
      .o_cnt_inc          (cnt_txs),
      .o_irq_evt          (irq_txs)
  );

  // EGRESS
  gfh_egress u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_mac_clk       (i_mac_clk),
      .i_mac_rst_n     (i_mac_rst_n),
      .i_tb            (tb),
      .i_cfg           (cfg),
      .i_grant_valid   (grant_valid),
      .i_grant         (grant),
      .o_grant_ready   (grant_ready),
      .o_buf_req       (buf_req),
      .o_buf_stream    (buf_stream),
      .o_buf_parity    (buf_parity),
      .o_buf_prb       (buf_prb),
      .o_buf_word      (buf_word),
      .i_buf_gnt       (buf_gnt),
      .i_buf_data      (buf_data),
      .o_departed_beats(departed_beats),
      .o_rel_drop      (rel_drop),
      .o_rel_drop_beats(rel_drop_beats),
      .o_store_free    (store_free),
      .o_mac_tx_tvalid (o_mac_tx_tvalid),
      .o_mac_tx_tdata  (o_mac_tx_tdata),
      .o_mac_tx_tkeep  (o_mac_tx_tkeep),
      .o_mac_tx_tlast  (o_mac_tx_tlast),
      .o_mac_tx_tuser  (o_mac_tx_tuser),
      .i_mac_tx_tready (i_mac_tx_tready),
      .o_cnt_inc       (cnt_egr),
      .o_irq_evt       (irq_egr)
  );

  // EVENT MERGE
  // Each counter index and interrupt bit is driven by exactly one unit, so an OR merges them.
  always_comb begin
    irq_dws = '0;
    irq_uws = '0;
    irq_dws[IRQ_DL_LATE_COMMIT] = dws_late;
    irq_uws[IRQ_UL_LATE_COMMIT] = uws_late;
  end

  assign cnt_all = cnt_tb | cnt_ing | cnt_dst | cnt_ust | cnt_jb | cnt_play | cnt_cap | cnt_txs |
      cnt_egr;
  assign irq_all = irq_tb | irq_ing | irq_dst | irq_ust | irq_dws | irq_uws | irq_play | irq_txs |
      irq_egr;

endmodule
