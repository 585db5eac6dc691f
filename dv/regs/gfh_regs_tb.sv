// Register header check against the package, with the CSR block's reset state and write checks.
module gfh_regs_tb;
  import gfh_pkg::*;

  import "DPI-C" function int gfh_hdr_count();
  import "DPI-C" function string gfh_hdr_name(input int index);
  import "DPI-C" function int gfh_hdr_lookup(
    input string name,
    output int unsigned value
  );

`ifdef GFH_LAYOUT_REDUCED
  localparam string NAME = "regs_reduced";
`else
  localparam string NAME = "regs";
`endif

  localparam logic [31:0] CAR_SMALL = 32'((10 << CAR_PRB_LSB) | (2 << CAR_LAYERS_LSB) |
      (8 << CAR_ANT_LSB) | (9 << CAR_MANT_LSB));

  int errors = 0;
  bit checked[string];

  function automatic void check(input string name, input int unsigned expected);
    int unsigned value;
    checked[name] = 1'b1;
    if (gfh_hdr_lookup(name, value) == 0) begin
      $display("FAIL %s missing from the header table", name);
      errors++;
    end else if (value != expected) begin
      $display("FAIL %s is 0x%0h in the header, 0x%0h in the RTL", name, value, expected);
      errors++;
    end
  endfunction

  function automatic void check_addr(input string name, input logic [APB_ADDR_W-1:0] addr);
    check(name, 32'(addr));
  endfunction

  function automatic void check_reason(input string name, input reason_e reason);
    check(name, 32'(reason));
  endfunction

  // ADDRESSES
  task automatic check_addresses();
    check_addr("GFH_A_BEAM_DL", A_BEAM_DL);
    check_addr("GFH_A_BEAM_UL", A_BEAM_UL);
    check_addr("GFH_A_REG", A_REG);
    check_addr("GFH_A_ID", A_ID);
    check_addr("GFH_A_CAR_CFG0", A_CAR_CFG0);
    check_addr("GFH_A_CAR_CFG1", A_CAR_CFG1);
    check_addr("GFH_A_CAR_CFG(1)", A_CAR_CFG1);
    check_addr("GFH_A_WIN_DL_OPEN", A_WIN_DL_OPEN);
    check_addr("GFH_A_WIN_DL_CLOSE", A_WIN_DL_CLOSE);
    check_addr("GFH_A_WIN_DL_PLAYOUT", A_WIN_DL_PLAYOUT);
    check_addr("GFH_A_WIN_UL_OPEN", A_WIN_UL_OPEN);
    check_addr("GFH_A_WIN_UL_CLOSE", A_WIN_UL_CLOSE);
    check_addr("GFH_A_WIN_UL_TXWIN", A_WIN_UL_TXWIN);
    check_addr("GFH_A_WIN_UL_GUARD", A_WIN_UL_GUARD);
    check_addr("GFH_A_SHAPER_RATE", A_SHAPER_RATE);
    check_addr("GFH_A_SHAPER_BUCKET", A_SHAPER_BUCKET);
    check_addr("GFH_A_ETH_TYPE", A_ETH_TYPE);
    check_addr("GFH_A_ETH_MTU", A_ETH_MTU);
    check_addr("GFH_A_ETH_DA_LO", A_ETH_DA_LO);
    check_addr("GFH_A_ETH_DA_HI", A_ETH_DA_HI);
    check_addr("GFH_A_ETH_SA_LO", A_ETH_SA_LO);
    check_addr("GFH_A_ETH_SA_HI", A_ETH_SA_HI);
    check_addr("GFH_A_BEAM_COMMIT", A_BEAM_COMMIT);
    check_addr("GFH_A_UL_BEAM_COMMIT", A_UL_BEAM_COMMIT);
    check_addr("GFH_A_STATUS", A_STATUS);
    check_addr("GFH_A_IRQ_STATUS", A_IRQ_STATUS);
    check_addr("GFH_A_IRQ_ENABLE", A_IRQ_ENABLE);
    check_addr("GFH_A_TIME_CYCLE", A_TIME_CYCLE);
    check_addr("GFH_A_TIME_POS", A_TIME_POS);
    check_addr("GFH_A_COUNTER0", A_COUNTER);
    check("GFH_A_COUNTER(127)", 32'(A_COUNTER) + 4 * (NCNT - 1));
    check("GFH_A_BEAM(GFH_A_BEAM_UL, 1, 1023, 7)",
          32'(A_BEAM_UL) | (1 << BEAM_CAR_BIT) | (1023 << BEAM_ID_LSB) | (7 << BEAM_ANT_LSB));
    check("GFH_BEAM_CAR_BIT", BEAM_CAR_BIT);
    check("GFH_BEAM_ID_LSB", BEAM_ID_LSB);
    check("GFH_BEAM_ANT_LSB", BEAM_ANT_LSB);
    check("GFH_ID_VALUE", ID_VALUE);
  endtask

  // FIELDS
  task automatic check_fields();
    check("GFH_CAR_PRB_LSB", CAR_PRB_LSB);
    check("GFH_CAR_PRB_WIDTH", NPRB_W);
    check("GFH_CAR_LAYERS_LSB", CAR_LAYERS_LSB);
    check("GFH_CAR_LAYERS_WIDTH", CAR_LAYERS_W);
    check("GFH_CAR_ANT_LSB", CAR_ANT_LSB);
    check("GFH_CAR_ANT_WIDTH", CAR_ANT_W);
    check("GFH_CAR_MANT_LSB", CAR_MANT_LSB);
    check("GFH_CAR_MANT_WIDTH", WIDTH_W);
    check("GFH_CAR_CFG_WORD(273, 4, 8, 9)",
          (273 << CAR_PRB_LSB) | (4 << CAR_LAYERS_LSB) | (8 << CAR_ANT_LSB) | (9 << CAR_MANT_LSB));
    check("GFH_ETH_TYPE_LSB", ETH_TYPE_LSB);
    check("GFH_ETH_TYPE_WIDTH", 16);
    check("GFH_ETH_VLAN_EN_BIT", ETH_VLAN_EN_BIT);
    check("GFH_ETH_MTU_LSB", ETH_MTU_LSB);
    check("GFH_ETH_MTU_WIDTH", 16);
    check("GFH_ETH_TCI_LSB", ETH_TCI_LSB);
    check("GFH_ETH_TCI_WIDTH", 16);
    check("GFH_MTU_STD", MTU_STD);
    check("GFH_MTU_JUMBO", MTU_JUMBO);
    check("GFH_STATUS_REASON_LSB", STATUS_REASON_LSB);
    check("GFH_STATUS_REASON_WIDTH", $bits(reason_e));
    check("GFH_STATUS_LOCKED_BIT", STATUS_LOCKED_BIT);
    check("GFH_STATUS_DL_PENDING_BIT", STATUS_DL_PENDING_BIT);
    check("GFH_STATUS_UL_PENDING_BIT", STATUS_UL_PENDING_BIT);
    check("GFH_STATUS_CAR_PENDING_LSB", STATUS_CAR_PENDING_LSB);
    check("GFH_COMMIT_SLOT_LSB", COMMIT_SLOT_LSB);
    check("GFH_COMMIT_SLOT_WIDTH", SLOT_W);
    check("GFH_COMMIT_PENDING_BIT", COMMIT_PENDING_BIT);
    check("GFH_TIME_POS_SYM_LSB", TIME_POS_SYM_LSB);
    check("GFH_TIME_POS_SYM_WIDTH", SYM_W);
    check("GFH_TIME_POS_SLOT_BIT", TIME_POS_SLOT_BIT);
    check("GFH_TIME_POS_SUBFRAME_LSB", TIME_POS_SUBFRAME_LSB);
    check("GFH_TIME_POS_SUBFRAME_WIDTH", SUBFRAME_W);
    check("GFH_TIME_POS_FRAME_LSB", TIME_POS_FRAME_LSB);
    check("GFH_TIME_POS_FRAME_WIDTH", FRAME_W);
    check("GFH_CAR_CFG_RESET", CAR_CFG_RESET);
  endtask

  // CODES
  task automatic check_codes();
    check_reason("GFH_RSN_NONE", RSN_NONE);
    check_reason("GFH_RSN_RANGE", RSN_RANGE);
    check_reason("GFH_RSN_ANTENNAS", RSN_ANTENNAS);
    check_reason("GFH_RSN_DL_LOAD", RSN_DL_LOAD);
    check_reason("GFH_RSN_DL_OPEN", RSN_DL_OPEN);
    check_reason("GFH_RSN_DL_LATENCY", RSN_DL_LATENCY);
    check_reason("GFH_RSN_DL_PLAYOUT", RSN_DL_PLAYOUT);
    check_reason("GFH_RSN_UL_TXWIN", RSN_UL_TXWIN);
    check_reason("GFH_RSN_BUCKET", RSN_BUCKET);
    check_reason("GFH_RSN_RATE_LOW", RSN_RATE_LOW);
    check_reason("GFH_RSN_RATE_HIGH", RSN_RATE_HIGH);
    check_reason("GFH_RSN_UL_OPEN", RSN_UL_OPEN);
    check_reason("GFH_RSN_COMMIT_PENDING", RSN_COMMIT_PENDING);
    check_reason("GFH_RSN_CAR_PENDING", RSN_CAR_PENDING);
    check("GFH_IRQ_CFG_REJECT", IRQ_CFG_REJECT);
    check("GFH_IRQ_LOCK", IRQ_LOCK);
    check("GFH_IRQ_TIME_STEP", IRQ_TIME_STEP);
    check("GFH_IRQ_DL_LATE_COMMIT", IRQ_DL_LATE_COMMIT);
    check("GFH_IRQ_UL_LATE_COMMIT", IRQ_UL_LATE_COMMIT);
    check("GFH_IRQ_COMMIT_ERR", IRQ_COMMIT_ERR);
    check("GFH_IRQ_UNDERRUN", IRQ_UNDERRUN);
    check("GFH_IRQ_ING_DROP", IRQ_ING_DROP);
    check("GFH_IRQ_TX_DROP", IRQ_TX_DROP);
    check("GFH_IRQ_SECT_REJECT", IRQ_SECT_REJECT);
    check("GFH_IRQ_CAR_PENDING", IRQ_CAR_PENDING);
    check("GFH_IRQ_COUNT", IRQ_W);
  endtask

  // COUNTERS
  task automatic check_counters();
    check("GFH_NCNT", NCNT);
    check("GFH_C_ING_DROP", C_ING_DROP);
    check("GFH_C_MAC_ERROR", C_MAC_ERROR);
    check("GFH_C_NOT_FOR_US", C_NOT_FOR_US);
    check("GFH_C_CPLANE_DROP", C_CPLANE_DROP);
    check("GFH_C_UNDERRUN", C_UNDERRUN);
    check("GFH_C_TIME_STEP", C_TIME_STEP);
    check("GFH_C_STEP_DISCARD", C_STEP_DISCARD);
    check("GFH_C_MALFORMED", C_MALFORMED);
    check("GFH_C_DL_REJ_SLOT", C_DL_REJ_SLOT);
    check("GFH_C_DL_REJ_LATE", C_DL_REJ_LATE);
    check("GFH_C_DL_REJ_OVERLAP", C_DL_REJ_OVERLAP);
    check("GFH_C_DL_REJ_FULL", C_DL_REJ_FULL);
    check("GFH_C_UL_REJ_SLOT", C_UL_REJ_SLOT);
    check("GFH_C_UL_REJ_LATE", C_UL_REJ_LATE);
    check("GFH_C_UL_REJ_OVERLAP", C_UL_REJ_OVERLAP);
    check("GFH_C_UL_REJ_FULL", C_UL_REJ_FULL);
    check("GFH_C_RX_FRAMES", C_RX_FRAMES);
    check("GFH_C_TX_FRAMES", C_TX_FRAMES);
    check("GFH_C_RX_RESET_LOSS", C_RX_RESET_LOSS);
    check("GFH_C_TX_RESET_LOSS", C_TX_RESET_LOSS);
    check("GFH_C_DL_REJ_RANGE", C_DL_REJ_RANGE);
    check("GFH_C_UL_REJ_RANGE", C_UL_REJ_RANGE);
    check("GFH_C_UL_CPLANE_DROP", C_UL_CPLANE_DROP);
    check("GFH_C_UL_SYM_DISCARD", C_UL_SYM_DISCARD);
    check("GFH_C_DL_STREAM", C_DL_STREAM);
    check("GFH_CD_MALFORMED", CD_MALFORMED);
    check("GFH_CD_SEQ_GAP_C", CD_SEQ_GAP_C);
    check("GFH_CD_SEQ_GAP_U", CD_SEQ_GAP_U);
    check("GFH_CD_EARLY", CD_EARLY);
    check("GFH_CD_LATE", CD_LATE);
    check("GFH_CD_DUPLICATE", CD_DUPLICATE);
    check("GFH_CD_MISSING", CD_MISSING);
    check("GFH_CD_UNSCHEDULED", CD_UNSCHEDULED);
    check("GFH_C_DL(7, GFH_CD_UNSCHEDULED)", C_DL_STREAM + 8 * 7 + CD_UNSCHEDULED);
    check("GFH_C_UL_STREAM", C_UL_STREAM);
    check("GFH_CU_MALFORMED", CU_MALFORMED);
    check("GFH_CU_SEQ_GAP_C", CU_SEQ_GAP_C);
    check("GFH_CU_TX_DROP_GRANT", CU_TX_DROP_GRANT);
    check("GFH_CU_TX_DROP_RELEASE", CU_TX_DROP_RELEASE);
    check("GFH_C_UL(7, GFH_CU_TX_DROP_RELEASE)", C_UL_STREAM + 4 * 7 + CU_TX_DROP_RELEASE);
  endtask

  // RESET STATE OF THE CSR BLOCK
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  tb_state_t tb_state = '0;

  always #1 clk = ~clk;

  gfh_csr u_csr (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(4'hF),
      .i_pprot('0),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .i_tb(tb_state),
      .o_cfg(),
      .o_car(),
      .o_car_load(),
      .o_dws_req(),
      .o_uws_req(),
      .o_ws_write(),
      .o_ws_carrier(),
      .o_ws_beam(),
      .o_ws_ant(),
      .o_ws_wdata(),
      .i_dws_ack(1'b0),
      .i_uws_ack(1'b0),
      .i_dws_rdata('0),
      .i_uws_rdata('0),
      .o_dws_commit_req(),
      .o_uws_commit_req(),
      .o_ws_commit_slot(),
      .i_dws_commit_pending(1'b0),
      .i_uws_commit_pending(1'b0),
      .i_cnt_inc('0),
      .i_irq_evt('0),
      .o_irq()
  );

  // One APB access, returning the read data and the error response
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic ok);
    int cycles = 0;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
      cycles++;
    end while (!pready && cycles < 100);
    #0.1;
    rdata = prdata;
    ok = pready && !pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic check_reset(input string name, input logic [APB_ADDR_W-1:0] addr,
                             input logic [31:0] adjust_mask = '0,
                             input logic [31:0] adjust_value = '0);
    int unsigned value;
    logic [31:0] rdata;
    logic ok;
    checked[name] = 1'b1;
    apb(1'b0, addr, '0, rdata, ok);
    if (gfh_hdr_lookup(name, value) == 0) begin
      $display("FAIL %s missing from the header table", name);
      errors++;
    end else begin
      value = (value & ~adjust_mask) | adjust_value;
      if (!ok || rdata != value) begin
        $display("FAIL %s expects 0x%0h from the header, reads 0x%0h after reset", name, value,
                 rdata);
        errors++;
      end
    end
  endtask

  // ACCEPTANCE OF WRITES
  // Writes one word, then reads STATUS.REASON and the word back
  task automatic check_write(input string what, input logic [APB_ADDR_W-1:0] addr,
                             input logic [31:0] wdata, input logic [APB_ADDR_W-1:0] read_addr,
                             input int unsigned reason, input logic [31:0] expected);
    logic [31:0] rdata;
    logic ok;
    int unsigned status_reason;
    apb(1'b1, addr, wdata, rdata, ok);
    if (!ok) begin
      $display("FAIL %s: write ended with an error", what);
      errors++;
    end
    apb(1'b0, A_STATUS, '0, rdata, ok);
    status_reason = (rdata >> STATUS_REASON_LSB) & ((1 << $bits(reason_e)) - 1);
    if (!ok || status_reason != reason) begin
      $display("FAIL %s: STATUS.REASON is %0d, expected %0d", what, status_reason, reason);
      errors++;
    end
    apb(1'b0, read_addr, '0, rdata, ok);
    if (!ok || rdata != expected) begin
      $display("FAIL %s: reads 0x%0h, expected 0x%0h", what, rdata, expected);
      errors++;
    end
  endtask

  // The UL window group with open_ul in ns and every other word at its reset value. Run before any
  // accepted UL write, so that a refused one reads back the reset value.
  task automatic check_ul_open(input int unsigned open_ns, input reason_e reason);
    int unsigned guard;
    int unsigned expected = open_ns;
    logic [31:0] rdata;
    logic ok;
    void'(gfh_hdr_lookup("GFH_WIN_UL_GUARD_RESET", guard));
    if (reason != RSN_NONE) void'(gfh_hdr_lookup("GFH_WIN_UL_OPEN_RESET", expected));
    apb(1'b1, A_WIN_UL_OPEN, open_ns, rdata, ok);
    if (!ok) begin
      $display("FAIL WIN_UL_OPEN %0d ns: staged write ended with an error", open_ns);
      errors++;
    end
    check_write($sformatf("WIN_UL_OPEN %0d ns", open_ns), A_WIN_UL_GUARD, guard, A_WIN_UL_OPEN,
                32'(reason), expected);
  endtask

  initial begin
    check_addresses();
    check_fields();
    check_codes();
    check_counters();

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
`ifdef GFH_LAYOUT_REDUCED
    // The header gives the full-size reset, and this build resets layers to its own NLAYER
    check_reset("GFH_CAR_CFG_RESET", A_CAR_CFG0, 32'(((1 << CAR_LAYERS_W) - 1) << CAR_LAYERS_LSB),
                32'(NLAYER << CAR_LAYERS_LSB));
`else
    check_reset("GFH_CAR_CFG_RESET", A_CAR_CFG0);
`endif
    check_reset("GFH_WIN_DL_OPEN_RESET", A_WIN_DL_OPEN);
    check_reset("GFH_WIN_DL_CLOSE_RESET", A_WIN_DL_CLOSE);
    check_reset("GFH_WIN_DL_PLAYOUT_RESET", A_WIN_DL_PLAYOUT);
    check_reset("GFH_WIN_UL_OPEN_RESET", A_WIN_UL_OPEN);
    check_reset("GFH_WIN_UL_CLOSE_RESET", A_WIN_UL_CLOSE);
    check_reset("GFH_WIN_UL_TXWIN_RESET", A_WIN_UL_TXWIN);
    check_reset("GFH_WIN_UL_GUARD_RESET", A_WIN_UL_GUARD);
    check_reset("GFH_SHAPER_RATE_RESET", A_SHAPER_RATE);
    check_reset("GFH_SHAPER_BUCKET_RESET", A_SHAPER_BUCKET);
    check_reset("GFH_ETH_TYPE_RESET", A_ETH_TYPE);
    check_reset("GFH_ETH_MTU_RESET", A_ETH_MTU);
    check_reset("GFH_ID_VALUE", A_ID);

    // UL_OPEN LIMIT
    // Cycles are floor(ns * 384 / 625), so 463,803 ns is the largest value within the 284,960
    // cycles of 307,200 - 22,240, and 464,323 ns is 285,280 cycles.
    check_ul_open(464323, RSN_UL_OPEN);
    check_ul_open(463804, RSN_UL_OPEN);
    check_ul_open(463803, RSN_NONE);

    // CARRIER WORD OF BOTH BUILDS
    check_write("CAR_CFG0 10 PRB, 2 layers", A_CAR_CFG0, CAR_SMALL, A_CAR_CFG0, 32'(RSN_NONE),
                CAR_SMALL);

    // Every header entry must have been compared
    for (int i = 0; i < gfh_hdr_count(); i++) begin
      if (!checked.exists(gfh_hdr_name(i))) begin
        $display("FAIL %s in the header table is not checked", gfh_hdr_name(i));
        errors++;
      end
    end

    if (errors == 0) begin
      $display("PASS %s", NAME);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d mismatches", NAME, errors);
    end
  end

endmodule
