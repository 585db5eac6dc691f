`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module tb_top;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_n = 1'b0;
  logic mac_rst_n;

  always #(CORE_PERIOD_PS / 2) clk = ~clk;
  always #(MAC_PERIOD_PS / 2) mac_clk = ~mac_clk;

  // DUT SIGNALS
  logic mac_rx_tvalid;
  logic [MAC_W-1:0] mac_rx_tdata;
  logic [MAC_KEEP_W-1:0] mac_rx_tkeep;
  logic mac_rx_tlast;
  logic mac_rx_tuser;
  logic mac_tx_tvalid;
  logic [MAC_W-1:0] mac_tx_tdata;
  logic [MAC_KEEP_W-1:0] mac_tx_tkeep;
  logic mac_tx_tlast;
  logic mac_tx_tuser;
  logic mac_tx_tready;
  logic rtx_tvalid;
  logic [BEAT_W-1:0] rtx_tdata;
  logic rtx_tlast;
  logic [RADIO_USER_W-1:0] rtx_tuser;
  logic rtx_tready;
  logic rrx_tvalid;
  logic [BEAT_W-1:0] rrx_tdata;
  logic rrx_tlast;
  logic [RADIO_USER_W-1:0] rrx_tuser;
  logic rrx_tready;
  logic sym_strobe;
  logic [SLOT_W-1:0] sym_slot;
  logic [SYM_W-1:0] sym_num;
  logic pps;
  logic [95:0] tod;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  gfh_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_mac_clk(mac_clk),
      .i_mac_rst_n(mac_rst_n),
      .i_mac_rx_tvalid(mac_rx_tvalid),
      .i_mac_rx_tdata(mac_rx_tdata),
      .i_mac_rx_tkeep(mac_rx_tkeep),
      .i_mac_rx_tlast(mac_rx_tlast),
      .i_mac_rx_tuser(mac_rx_tuser),
      .o_mac_tx_tvalid(mac_tx_tvalid),
      .o_mac_tx_tdata(mac_tx_tdata),
      .o_mac_tx_tkeep(mac_tx_tkeep),
      .o_mac_tx_tlast(mac_tx_tlast),
      .o_mac_tx_tuser(mac_tx_tuser),
      .i_mac_tx_tready(mac_tx_tready),
      .o_rtx_tvalid(rtx_tvalid),
      .o_rtx_tdata(rtx_tdata),
      .o_rtx_tlast(rtx_tlast),
      .o_rtx_tuser(rtx_tuser),
      .i_rtx_tready(rtx_tready),
      .i_rrx_tvalid(rrx_tvalid),
      .i_rrx_tdata(rrx_tdata),
      .i_rrx_tlast(rrx_tlast),
      .i_rrx_tuser(rrx_tuser),
      .o_rrx_tready(rrx_tready),
      .o_sym_strobe(sym_strobe),
      .o_sym_slot(sym_slot),
      .o_sym_num(sym_num),
      .i_pps(pps),
      .i_tod(tod),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  // MODELS OF THE SURROUNDINGS
  gfh_tb_apb u_apb (
      .i_clk(clk),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  gfh_tb_mac u_mac (
      .i_mac_clk  (mac_clk),
      .o_mac_rst_n(mac_rst_n),
      .o_rx_tvalid(mac_rx_tvalid),
      .o_rx_tdata (mac_rx_tdata),
      .o_rx_tkeep (mac_rx_tkeep),
      .o_rx_tlast (mac_rx_tlast),
      .o_rx_tuser (mac_rx_tuser),
      .i_tx_tvalid(mac_tx_tvalid),
      .i_tx_tdata (mac_tx_tdata),
      .i_tx_tkeep (mac_tx_tkeep),
      .i_tx_tlast (mac_tx_tlast),
      .i_tx_tuser (mac_tx_tuser),
      .o_tx_tready(mac_tx_tready)
  );

  gfh_tb_phy u_phy (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rtx_tvalid(rtx_tvalid),
      .i_rtx_tdata(rtx_tdata),
      .i_rtx_tlast(rtx_tlast),
      .i_rtx_tuser(rtx_tuser),
      .o_rtx_tready(rtx_tready),
      .o_rrx_tvalid(rrx_tvalid),
      .o_rrx_tdata(rrx_tdata),
      .o_rrx_tlast(rrx_tlast),
      .o_rrx_tuser(rrx_tuser),
      .i_rrx_tready(rrx_tready),
      .i_sym_strobe(sym_strobe),
      .i_sym_slot(sym_slot),
      .i_sym_num(sym_num)
  );

  gfh_tb_timing u_timing (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_pps(pps),
      .o_tod(tod),
      .i_sym_strobe(sym_strobe),
      .i_sym_slot(sym_slot),
      .i_sym_num(sym_num)
  );

  gfh_tb_sva u_sva (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_mac_clk(mac_clk),
      .i_mac_rst_n(mac_rst_n),
      .i_mac_tx_tvalid(mac_tx_tvalid),
      .i_mac_tx_tdata(mac_tx_tdata),
      .i_mac_tx_tkeep(mac_tx_tkeep),
      .i_mac_tx_tlast(mac_tx_tlast),
      .i_mac_tx_tuser(mac_tx_tuser),
      .i_mac_tx_tready(mac_tx_tready),
      .i_rtx_tvalid(rtx_tvalid),
      .i_rtx_tdata(rtx_tdata),
      .i_rtx_tlast(rtx_tlast),
      .i_rtx_tuser(rtx_tuser),
      .i_rtx_tready(rtx_tready),
      .i_rrx_tready(rrx_tready),
      .i_sym_strobe(sym_strobe),
      .i_psel(psel),
      .i_penable(penable),
      .i_pready(pready),
      .i_pslverr(pslverr),
      .i_irq(irq)
  );

  // TESTS
  // Tasks are kept out of line (no_inline_task) to hold the C++ build to about a minute. They reach
  // state in other modules, which Verilator reports as IMPURE, so each file turns that off.
  gfh_tb_env u_env ();
  gfh_tb_rx_first u_rx_first ();
  gfh_tb_irq_rise u_irq_rise ();
  gfh_tb_tests_time u_tests_time ();
  gfh_tb_tests_dl u_tests_dl ();
  gfh_tb_tests_ul u_tests_ul ();
  gfh_tb_tests_reset u_tests_reset ();
  gfh_tb_tests_load u_tests_load ();
  gfh_tb_tests_csr u_tests_csr ();
  gfh_tb_tests_sect u_tests_sect ();
  gfh_tb_tests_small u_tests_small ();
  gfh_tb_tests_cov u_tests_cov ();
  gfh_tb_tests_mut u_tests_mut ();
  gfh_tb_tests_race u_tests_race ();
  gfh_tb_tests_ulrej u_tests_ulrej ();
  gfh_tb_tests_wire u_tests_wire ();
  gfh_tb_tests_step u_tests_step ();
  gfh_tb_tests_hold u_tests_hold ();
  gfh_tb_tests_gaps u_tests_gaps ();
  gfh_tb_tests_layer_cut u_tests_layer_cut ();
  gfh_tb_tests_pop_race u_tests_pop_race ();
  gfh_tb_tests_width_queue u_tests_width_queue ();
  gfh_tb_tests_accepted_cut u_tests_accepted_cut ();
  gfh_tb_tests_step_head u_tests_step_head ();
  gfh_tb_tests_probe u_tests_probe ();
  gfh_tb_tests_ul_step_lists u_tests_ul_step_lists ();
  gfh_tb_tests_ul_mtu u_tests_ul_mtu ();
  gfh_tb_tests_ul_bucket u_tests_ul_bucket ();
  gfh_tb_tests_ul_vlan u_tests_ul_vlan ();
  gfh_tb_tests_capture_step u_tests_capture_step ();
  gfh_tb_tests_ul_step_frames u_tests_ul_step_frames ();
  gfh_tb_tests_reset_ports u_tests_reset_ports ();
  gfh_tb_tests_sect_timing u_tests_sect_timing ();
  gfh_tb_tests_rx_gap u_tests_rx_gap ();
  gfh_tb_tests_ul_step_overlap u_tests_ul_step_overlap ();
  gfh_tb_tests_ul_late u_tests_ul_late ();
  gfh_tb_tests_ul_edges u_tests_ul_edges ();
  gfh_tb_tests_ul_late_capture u_tests_ul_late_capture ();
`ifdef GFH_COVERAGE
  gfh_tb_cover u_cover ();
`endif

  // CORE RESET
  initial begin
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Holds the core domain in reset; with apb_first an access starts in the first cycle after it
  // With traffic_first, radio RX beats also start in that cycle.
  task automatic core_reset(int cycles, bit apb_first = 0, logic [APB_ADDR_W-1:0] apb_addr = A_ID,
                            bit traffic_first = 0);
    logic [31:0] data;
    bit err;
    /*verilator no_inline_task*/
    @(posedge clk);
    rst_n <= 1'b0;
    u_timing.core_reset_seen();
    u_mac.core_reset_seen();
    u_env.expected_mac_errors = 0;
    gfh_dpi_reset();
    mirror_reset();
    u_mac.core_release_armed = 1;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    if (traffic_first) begin
      fork
        u_phy.stray_here(48);
      join_none
    end
    if (apb_first) begin
      while (u_apb.busy) tb_fail("APB busy when the core reset ended");
      u_apb.access_here(1'b0, apb_addr, '0, 4'h0, data, err);
      if (err) tb_fail("APB access in the first cycle after core reset ended with PSLVERR");
      last_reset_read = data;
    end
    model_cfg_windows();
    model_cfg_eth();
  endtask

  logic [31:0] last_reset_read;

  // WATCHDOG
  initial begin
    forever begin
      #(CORE_PERIOD_PS * 50_000);
      if (cyc_now() > watchdog_cycles)
        tb_fail($sformatf("watchdog: still running after %0d core cycles", watchdog_cycles));
    end
  end

  // TEST SELECTION
  // A run of the reduced layout sizes passes under a name of its own, as the register check does
`ifdef GFH_LAYOUT_REDUCED
  localparam string RUN_SUFFIX = "_reduced";
`else
  localparam string RUN_SUFFIX = "";
`endif

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "none";
    test_name = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("verbose=%d", verbose));
    void'($urandom(seed));
    gfh_dpi_reset();
    mirror_reset();

    case (name)
      // time base and registers
      "time_lock": u_tests_time.time_lock();
      "time_wrap_pps": u_tests_time.time_wrap_pps();
      "time_step": u_tests_time.time_step();
      "csr_reset_values": u_tests_time.csr_reset_values();
      "csr_reject": u_tests_time.csr_reject();
      "csr_bringup": u_tests_time.csr_bringup();
      "csr_apb_after_reset": u_tests_time.csr_apb_after_reset();
      "csr_apb_errors": u_tests_time.csr_apb_errors();
      "csr_commit_pending": u_tests_time.csr_commit_pending();
      "csr_car_pending": u_tests_csr.csr_car_pending();
      "csr_access_bound": u_tests_csr.csr_access_bound();
      "csr_random": u_tests_csr.csr_random();
      // downlink
      "dl_basic": u_tests_dl.dl_basic();
      "dl_carrier1": u_tests_dl.dl_carrier1();
      "dl_uplane_first": u_tests_dl.dl_uplane_first();
      "dl_phy_backpressure": u_tests_dl.dl_phy_backpressure();
      "eth_vlan": u_tests_dl.eth_vlan();
      "dl_random_order": u_tests_dl.dl_random_order();
      "dl_widths": u_tests_dl.dl_widths();
      "dl_missing": u_tests_dl.dl_missing();
      "dl_early_late_dup": u_tests_dl.dl_early_late_dup();
      "dl_malformed_gap": u_tests_dl.dl_malformed_gap();
      "dl_exp_overflow": u_tests_dl.dl_exp_overflow();
      "dl_full_size": u_tests_dl.dl_full_size();
      "dl_frame_wrap": u_tests_dl.dl_frame_wrap();
      "dl_two_carriers": u_tests_dl.dl_two_carriers();
      "dl_cplane_burst": u_tests_dl.dl_cplane_burst();
      "dl_cplane_64": u_tests_dl.dl_cplane_64();
      "dl_cplane_burst_no_gap": u_tests_wire.dl_cplane_burst_no_gap();
      "dl_two_carriers_no_gap": u_tests_wire.dl_two_carriers_no_gap();
      "dl_beam_partial": u_tests_dl.dl_beam_partial();
      "dl_beam_after_reset": u_tests_dl.dl_beam_after_reset();
      "dl_beam_uncommitted": u_tests_dl.dl_beam_uncommitted();
      "dl_commit_first_symbol": u_tests_dl.dl_commit_first_symbol();
      "dl_commit_step": u_tests_dl.dl_commit_step();
      "dl_width_change": u_tests_dl.dl_width_change();
      "dl_step_forward": u_tests_dl.dl_step_forward();
      "dl_step_backward": u_tests_dl.dl_step_backward();
      "dl_sect_reject": u_tests_sect.dl_sect_reject();
      "dl_commit_race": u_tests_sect.dl_commit_race();
      "dl_small_frames": u_tests_small.dl_small_frames();
      "dl_sect_overlap_later": u_tests_mut.dl_sect_overlap_later();
      // uplink
      "ul_basic": u_tests_ul.ul_basic();
      "ul_rx_back_to_back": u_tests_rx_gap.ul_rx_back_to_back();
      "ul_rx_back_to_back_two_carriers": u_tests_rx_gap.ul_rx_back_to_back_two_carriers();
      "ul_bucket_pending_car": u_tests_rx_gap.ul_bucket_pending_car();
      "ul_commit_first_symbol": u_tests_ul.ul_commit_first_symbol();
      "ul_seq_wrap": u_tests_ul.ul_seq_wrap();
      "ul_shaper": u_tests_ul.ul_shaper();
      "ul_width_change": u_tests_ul.ul_width_change();
      "ul_frame_wrap": u_tests_ul.ul_frame_wrap();
      "ul_two_carriers": u_tests_ul.ul_two_carriers();
      "ul_mtu_split": u_tests_ul.ul_mtu_split();
      "ul_jumbo": u_tests_ul.ul_jumbo();
      "ul_window_drop": u_tests_ul.ul_window_drop();
      "ul_mac_stall": u_tests_ul.ul_mac_stall();
      "ul_step_backward": u_tests_ul.ul_step_backward();
      "ul_sect_reject": u_tests_sect.ul_sect_reject();
      "ul_commit_race": u_tests_sect.ul_commit_race();
      "ul_small_frames": u_tests_small.ul_small_frames();
      "ul_small_frames_no_gap": u_tests_wire.ul_small_frames_no_gap();
      "ul_small_stall": u_tests_mut.ul_small_stall();
      "ul_slot_fields": u_tests_mut.ul_slot_fields();
      "ul_step_discard": u_tests_mut.ul_step_discard();
      "dl_range_race": u_tests_race.dl_range_race();
      "ul_range_race": u_tests_race.ul_range_race();
      "dl_step_sect_gone": u_tests_step.dl_step_sect_gone();
      "ul_step_sect_gone": u_tests_step.ul_step_sect_gone();
      "dl_step_sect_kept": u_tests_step.dl_step_sect_kept();
      "ul_step_sect_kept": u_tests_step.ul_step_sect_kept();
      "dl_step_back_sect_kept": u_tests_step.dl_step_back_sect_kept();
      "ul_step_rx_window": u_tests_step.ul_step_rx_window();
      "ul_step_rx_before_strobe": u_tests_step.ul_step_rx_before_strobe();
      "ul_step_held_buffer": u_tests_hold.ul_step_held_buffer();
      "ul_range_step": u_tests_ulrej.ul_range_step();
      "dl_layer_cut": u_tests_layer_cut.dl_layer_cut();
      "ul_layer_cut": u_tests_layer_cut.ul_layer_cut();
      "car_widths": u_tests_gaps.car_widths('{10, 13}, '{8, 15});
      "car_widths_16": u_tests_gaps.car_widths('{11, 16}, '{16, 14});
      "ul_beam_uncommitted": u_tests_gaps.ul_beam_uncommitted();
      "ul_edf_order": u_tests_gaps.ul_edf_order();
      "dl_pop_race": u_tests_pop_race.dl_pop_race();
      "ul_pop_race": u_tests_pop_race.ul_pop_race();
      "dl_width_queue": u_tests_width_queue.dl_width_queue();
      "dl_accepted_cut": u_tests_accepted_cut.dl_accepted_cut();
      "ul_step_unread_lists": u_tests_ul_step_lists.ul_step_unread_lists();
      "ul_mtu_change": u_tests_ul_mtu.ul_mtu_change();
      "ul_bucket_oversize": u_tests_ul_bucket.ul_bucket_oversize();
      "ul_vlan_change": u_tests_ul_vlan.ul_vlan_change();
      "dl_step_queued_walk": u_tests_step_head.dl_step_queued_walk();
      "dl_step_head_window": u_tests_step_head.dl_step_head_window();
      "dl_step_back_early": u_tests_step_head.dl_step_back_early();
      "ul_step_first_beat": u_tests_capture_step.ul_step_first_beat();
      "ul_unfit_drop": u_tests_capture_step.ul_unfit_drop();
      "ul_step_frames": u_tests_ul_step_frames.ul_step_frames();
      "capture_step_inflight": u_tests_ul_step_overlap.capture_step_inflight();
      "ul_section_after_capture": u_tests_ul_late.ul_section_after_capture();
      "ul_step_double_hold": u_tests_ul_step_overlap.ul_step_double_hold();
      "ul_late_after_strobe": u_tests_ul_late.ul_late_after_strobe();
      "ul_late_step_past": u_tests_ul_late.ul_late_step_past();
      "ul_late_long_section": u_tests_ul_late.ul_late_long_section();
      "ul_late_written_in_capture": u_tests_ul_late_capture.ul_late_written_in_capture();
      "sect_queue_full_lanes": u_tests_sect_timing.sect_queue_full_lanes();
      "dl_head_pop_race": u_tests_sect_timing.dl_head_pop_race();
      "car_slot_edge": u_tests_sect_timing.car_slot_edge();
      "ul_open_max_edge": u_tests_ul_edges.ul_open_max_edge();
      // resets
      "reset_mac_traffic": u_tests_reset.reset_mac_traffic();
      "reset_core_traffic": u_tests_reset.reset_core_traffic();
      "reset_core_mac_side": u_tests_reset_ports.reset_core_mac_side();
      "reset_core_pps": u_tests_reset_ports.reset_core_pps();
      "reset_mac_rx_drop": u_tests_reset_ports.reset_mac_rx_drop();
      "ul_reset_mid_rx": u_tests_ul_edges.ul_reset_mid_rx();
      // coverage
      "cov_ul_commit_pending": u_tests_cov.cov_ul_commit_pending();
      "cov_underrun": u_tests_cov.cov_underrun();
      "cov_stream_counters": u_tests_cov.cov_stream_counters();
      "cov_cplane_queue_full": u_tests_cov.cov_cplane_queue_full();
      "cov_ul_stall_drops": u_tests_cov.cov_ul_stall_drops();
      "cov_mac_reset_tx": u_tests_cov.cov_mac_reset_tx();
      "cov_core_reset_stall": u_tests_cov.cov_core_reset_stall();
      "cov_dl_write_stall": u_tests_cov.cov_dl_write_stall();
      // combined random runs
      "probe_dl_mix": u_tests_probe.probe_dl_mix();
      "probe_ul_wrap": u_tests_probe.probe_ul_wrap();
      "probe_reset_mix": u_tests_probe.probe_reset_mix();
      "probe_ul_mtu_queued": u_tests_probe.probe_ul_mtu_queued();
      "reset_mac_tx_frames": u_tests_probe.reset_mac_tx_frames();
      // full load
      "full_load": u_tests_load.full_load();
      default: tb_fail("unknown test");
    endcase

    $display("PASS %s%s", name, RUN_SUFFIX);
    $finish;
  end

endmodule
