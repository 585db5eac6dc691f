// Reset from X of the gfh_top netlist, with a check that every control output is known afterwards.
`timescale 1ps / 1fs

module tb_gate_xcheck;
  localparam real CORE_PERIOD_PS = 1627.604;
  localparam MAC_PERIOD_PS = 2560;
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 256;

  // CLOCKS AND RESETS
  reg clk = 1'b0;
  reg mac_clk = 1'b0;
  reg rst_n = 1'b0;
  reg mac_rst_n = 1'b0;

  always #(CORE_PERIOD_PS / 2) clk = ~clk;
  always #(MAC_PERIOD_PS / 2) mac_clk = ~mac_clk;

  // INPUTS
  // Valid, select and PPS inputs are low, as their protocols require during and after reset.
  // Every other input stays X.
  reg          mac_rx_tvalid = 1'b0;
  reg          rrx_tvalid = 1'b0;
  reg          psel = 1'b0;
  reg          penable = 1'b0;
  reg          pps = 1'b0;
  reg  [ 63:0] mac_rx_tdata;
  reg  [  7:0] mac_rx_tkeep;
  reg          mac_rx_tlast;
  reg          mac_rx_tuser;
  reg          mac_tx_tready;
  reg          rtx_tready;
  reg  [127:0] rrx_tdata;
  reg          rrx_tlast;
  reg  [  7:0] rrx_tuser;
  reg  [ 95:0] tod;
  reg          pwrite;
  reg  [ 17:0] paddr;
  reg  [ 31:0] pwdata;
  reg  [  3:0] pstrb;
  reg  [  2:0] pprot;

  // OUTPUTS
  wire         mac_tx_tvalid;
  wire [ 63:0] mac_tx_tdata;
  wire [  7:0] mac_tx_tkeep;
  wire         mac_tx_tlast;
  wire         mac_tx_tuser;
  wire         rtx_tvalid;
  wire [127:0] rtx_tdata;
  wire         rtx_tlast;
  wire [  7:0] rtx_tuser;
  wire         rrx_tready;
  wire         sym_strobe;
  wire [ 12:0] sym_slot;
  wire [  3:0] sym_num;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;

  gfh_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_mac_clk      (mac_clk),
      .i_mac_rst_n    (mac_rst_n),
      .i_mac_rx_tvalid(mac_rx_tvalid),
      .i_mac_rx_tdata (mac_rx_tdata),
      .i_mac_rx_tkeep (mac_rx_tkeep),
      .i_mac_rx_tlast (mac_rx_tlast),
      .i_mac_rx_tuser (mac_rx_tuser),
      .o_mac_tx_tvalid(mac_tx_tvalid),
      .o_mac_tx_tdata (mac_tx_tdata),
      .o_mac_tx_tkeep (mac_tx_tkeep),
      .o_mac_tx_tlast (mac_tx_tlast),
      .o_mac_tx_tuser (mac_tx_tuser),
      .i_mac_tx_tready(mac_tx_tready),
      .o_rtx_tvalid   (rtx_tvalid),
      .o_rtx_tdata    (rtx_tdata),
      .o_rtx_tlast    (rtx_tlast),
      .o_rtx_tuser    (rtx_tuser),
      .i_rtx_tready   (rtx_tready),
      .i_rrx_tvalid   (rrx_tvalid),
      .i_rrx_tdata    (rrx_tdata),
      .i_rrx_tlast    (rrx_tlast),
      .i_rrx_tuser    (rrx_tuser),
      .o_rrx_tready   (rrx_tready),
      .o_sym_strobe   (sym_strobe),
      .o_sym_slot     (sym_slot),
      .o_sym_num      (sym_num),
      .i_pps          (pps),
      .i_tod          (tod),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq)
  );

  // CONTROL OUTPUTS
  wire [6:0] core_control = {rtx_tvalid, rtx_tlast, rrx_tready, sym_strobe, pready, pslverr, irq};
  wire [1:0] mac_control = {mac_tx_tvalid, mac_tx_tlast};
  reg  [6:0] core_unknown = 7'd0;
  reg  [1:0] mac_unknown = 2'd0;
  reg        checking = 1'b0;
  integer    core_checks = 0;
  integer    mac_checks = 0;

  function [8:0] unknown_bits(input [8:0] value);
    integer i;
    for (i = 0; i < 9; i = i + 1) unknown_bits[i] = value[i] !== 1'b0 && value[i] !== 1'b1;
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      core_checks = core_checks + 1;
      core_unknown = core_unknown | unknown_bits({2'b00, core_control});
    end
  end

  always @(negedge mac_clk) begin
    if (checking) begin
      mac_checks = mac_checks + 1;
      mac_unknown = mac_unknown | unknown_bits({7'd0, mac_control});
    end
  end

  task report(input [8*16-1:0] name, input unknown_bit);
    if (unknown_bit !== 1'b0) $display("FAIL %0s is X or Z after reset", name);
  endtask

  // SEQUENCE
  // Both resets are held together for 16 cycles of the slower clock, and each is released at an
  // edge of its own clock.
  initial begin
    repeat (RESET_CYCLES) @(posedge mac_clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge mac_clk);
    mac_rst_n <= 1'b1;
    $display("reset released at %0t ps", $time);

    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    checking = 1'b0;

    report("o_rtx_tvalid", core_unknown[6]);
    report("o_rtx_tlast", core_unknown[5]);
    report("o_rrx_tready", core_unknown[4]);
    report("o_sym_strobe", core_unknown[3]);
    report("o_pready", core_unknown[2]);
    report("o_pslverr", core_unknown[1]);
    report("o_irq", core_unknown[0]);
    report("o_mac_tx_tvalid", mac_unknown[1]);
    report("o_mac_tx_tlast", mac_unknown[0]);
    $display("checked %0d core and %0d MAC cycles after reset", core_checks, mac_checks);
    if (core_unknown === 7'd0 && mac_unknown === 2'd0) $display("PASS xcheck");
    $finish;
  end
endmodule
