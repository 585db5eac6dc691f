// Configuration registers with staged groups, conversion, checking and the carrier schedule.
module gfh_csr_cfg
  import gfh_pkg::*;
#(
    localparam int unsigned WORD_W = 5  // byte address bits 6:2 inside the register page
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  tb_state_t                     i_tb,
    input  logic                          i_start,    // write to a configuration word
    input  logic           [  WORD_W-1:0] i_word,
    input  logic           [        31:0] i_wdata,
    output logic                          o_done,     // held until i_apply
    output logic                          o_checked,  // a group commit was checked
    output reason_e                       o_reason,
    input  logic                          i_apply,    // cycle in which the access ends
    output logic                          o_plain,    // i_word is staged without conversion
    input  logic                          i_stage,    // last cycle of a plain word write
    output logic           [        31:0] o_rd_data,
    output cfg_t                          o_cfg,
    output car_cfg_sched_t [NCARRIER-1:0] o_car,
    output logic           [NCARRIER-1:0] o_car_load  // o_car changes at the next edge
);

  // WORDS AND FIELDS
  localparam logic [WORD_W-1:0] W_CAR0 = A_CAR_CFG0[6:2];
  localparam logic [WORD_W-1:0] W_CAR1 = A_CAR_CFG1[6:2];
  localparam logic [WORD_W-1:0] W_DL_OPEN = A_WIN_DL_OPEN[6:2];
  localparam logic [WORD_W-1:0] W_DL_CLOSE = A_WIN_DL_CLOSE[6:2];
  localparam logic [WORD_W-1:0] W_DL_PLAYOUT = A_WIN_DL_PLAYOUT[6:2];
  localparam logic [WORD_W-1:0] W_UL_OPEN = A_WIN_UL_OPEN[6:2];
  localparam logic [WORD_W-1:0] W_UL_CLOSE = A_WIN_UL_CLOSE[6:2];
  localparam logic [WORD_W-1:0] W_UL_TXWIN = A_WIN_UL_TXWIN[6:2];
  localparam logic [WORD_W-1:0] W_UL_GUARD = A_WIN_UL_GUARD[6:2];
  localparam logic [WORD_W-1:0] W_RATE = A_SHAPER_RATE[6:2];
  localparam logic [WORD_W-1:0] W_BUCKET = A_SHAPER_BUCKET[6:2];
  localparam logic [WORD_W-1:0] W_ETH_TYPE = A_ETH_TYPE[6:2];
  localparam logic [WORD_W-1:0] W_ETH_MTU = A_ETH_MTU[6:2];
  localparam logic [WORD_W-1:0] W_DA_LO = A_ETH_DA_LO[6:2];
  localparam logic [WORD_W-1:0] W_DA_HI = A_ETH_DA_HI[6:2];
  localparam logic [WORD_W-1:0] W_SA_LO = A_ETH_SA_LO[6:2];
  localparam logic [WORD_W-1:0] W_SA_HI = A_ETH_SA_HI[6:2];

  // Window fields in register order, DL open to UL guard
  localparam int unsigned NWIN = 7;
  localparam int unsigned WIN_IDX_W = 3;
  localparam int unsigned DL_PLAYOUT_IDX = 2;
  localparam int unsigned UL_OPEN_IDX = 3;
  localparam int unsigned RATE_W = 15;
  localparam int unsigned RATE_IN_W = 16;
  localparam int unsigned INC_W = 28;
  localparam int unsigned BUCKET_W = 16;

  // Exact over the whole input range of each conversion
  localparam logic [63:0] NS_MULT = 64'd2638827907;  // ceil(2^32 * 384 / 625)
  localparam int unsigned NS_SHIFT = 32;
  localparam logic [63:0] RATE_MULT = 64'd447392427;  // ceil(2^17 * 10240 / 3)
  localparam int unsigned RATE_SHIFT = 17;

  function automatic logic [CYCW_W-1:0] ns_to_cyc(input longint ns);
    return CYCW_W'(ns * 384 / 625);
  endfunction

  localparam logic [NWIN-1:0][NS_W-1:0] WIN_NS_RESET = {
    NS_W'(2000), NS_W'(55000), NS_W'(0), NS_W'(125000), NS_W'(30000), NS_W'(40000), NS_W'(125000)
  };
  localparam int unsigned RATE_RESET = 20000;
  localparam logic [INC_W-1:0] INC_RESET = INC_W'(longint'(RATE_RESET) * 10240 / 3);
  localparam int unsigned BUCKET_RESET = 18000;
  localparam car_cfg_t CAR_RESET = '{prb: '0, layers: 3'(NLAYER), width: WIDTH_W'(9)};

  function automatic logic is_window(input logic [WORD_W-1:0] word);
    return word inside {W_DL_OPEN, W_DL_CLOSE, W_DL_PLAYOUT, W_UL_OPEN, W_UL_CLOSE, W_UL_TXWIN,
                        W_UL_GUARD};
  endfunction

  // DL words sit at 0x20..0x28 and UL words at 0x30..0x3C
  function automatic logic [WIN_IDX_W-1:0] window_index(input logic [WORD_W-1:0] word);
    if (word <= W_DL_PLAYOUT) return WIN_IDX_W'(word - W_DL_OPEN);
    else return WIN_IDX_W'(word - W_UL_OPEN + WORD_W'(UL_OPEN_IDX));
  endfunction

  function automatic logic is_plain(input logic [WORD_W-1:0] word);
    return word inside {W_ETH_TYPE, W_ETH_MTU, W_DA_LO, W_DA_HI, W_SA_LO};
  endfunction

  function automatic logic [WORD_W-1:0] car_word_index(input int c);
    return (c == 0) ? W_CAR0 : W_CAR1;
  endfunction

  function automatic logic [31:0] car_word(input car_cfg_t cfg);
    car_word = '0;
    car_word[CAR_PRB_LSB+:NPRB_W] = cfg.prb;
    car_word[CAR_LAYERS_LSB+:CAR_LAYERS_W] = cfg.layers;
    car_word[CAR_ANT_LSB+:CAR_ANT_W] = CAR_ANT_W'(NANT);
    car_word[CAR_MANT_LSB+:WIDTH_W] = cfg.width;
  endfunction

  // SEQUENCE
  typedef enum logic [2:0] {
    C_IDLE,
    C_CONVERT,
    C_CHECK,
    C_VALIDATE,
    C_HOLD
  } cstate_e;

  cstate_e state_r;
  logic checked_r;
  reason_e reason_r;
  logic ns_start_r;
  logic rate_start_r;
  logic check_start_r;
  logic ns_valid;
  logic rate_valid;
  logic check_done;
  reason_e check_reason;
  car_cfg_sched_t [NCARRIER-1:0] car_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      checked_r <= 1'b0;
      reason_r <= RSN_NONE;
      ns_start_r <= 1'b0;
      rate_start_r <= 1'b0;
      check_start_r <= 1'b0;
    end else begin
      ns_start_r <= 1'b0;
      rate_start_r <= 1'b0;
      check_start_r <= 1'b0;

      unique case (state_r)
        C_IDLE: begin
          checked_r <= 1'b0;
          if (i_start) begin
            if (is_window(i_word)) begin
              ns_start_r <= 1'b1;
              state_r <= C_CONVERT;
            end else if (i_word == W_RATE) begin
              rate_start_r <= 1'b1;
              state_r <= C_CONVERT;
            end else begin
              state_r <= C_CHECK;
            end
          end
        end

        C_CONVERT: begin
          if (ns_valid) begin
            state_r <= (i_word == W_DL_PLAYOUT || i_word == W_UL_GUARD) ? C_CHECK : C_HOLD;
          end else if (rate_valid) begin
            state_r <= C_HOLD;
          end
        end

        C_CHECK: begin
          check_start_r <= 1'b1;
          state_r <= C_VALIDATE;
        end

        C_VALIDATE: begin
          if (check_done) begin
            checked_r <= 1'b1;
            reason_r  <= check_reason;
            state_r   <= C_HOLD;
          end
        end

        C_HOLD: if (i_apply) state_r <= C_IDLE;

        default: state_r <= C_IDLE;
      endcase
    end
  end

  assign o_done = state_r == C_HOLD;
  assign o_checked = checked_r;
  assign o_plain = is_plain(i_word);
  assign o_reason = reason_r;

  // CONVERSIONS
  logic [CYCW_W-1:0] ns_cycles;
  logic [INC_W-1:0] rate_inc;
  logic [RATE_IN_W-1:0] rate_in;

  assign rate_in = (i_wdata[31:RATE_IN_W] != '0) ? '1 : i_wdata[RATE_IN_W-1:0];

  gfh_const_mult #(
      .IN_W (NS_W),
      .OUT_W(CYCW_W),
      .SHIFT(NS_SHIFT),
      .MULT (NS_MULT)
  ) u_ns_cyc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ns_start_r),
      .i_x    (i_wdata[NS_W-1:0]),
      .o_valid(ns_valid),
      .o_y    (ns_cycles)
  );

  gfh_const_mult #(
      .IN_W (RATE_IN_W),
      .OUT_W(INC_W),
      .SHIFT(RATE_SHIFT),
      .MULT (RATE_MULT)
  ) u_rate_inc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rate_start_r),
      .i_x    (rate_in),
      .o_valid(rate_valid),
      .o_y    (rate_inc)
  );

  // STAGED WORDS
  // Words other than a group's commit word land here and are checked when the commit word is
  // written. They persist, so a later commit reuses them.
  logic [NWIN-1:0][NS_W-1:0] stage_ns_r;
  logic [NWIN-1:0] stage_over_r;
  logic [NWIN-1:0][CYCW_W-1:0] stage_cyc_r;
  logic [RATE_IN_W-1:0] stage_rate_r;
  logic [INC_W-1:0] stage_inc_r;
  logic [BUCKET_W:0] stage_bucket_r;
  logic [15:0] stage_ethertype_r;
  logic stage_vlan_en_r;
  logic [15:0] stage_mtu_r;
  logic [15:0] stage_tci_r;
  logic [47:0] stage_da_r;
  logic [47:0] stage_sa_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_ns_r   <= WIN_NS_RESET;
      stage_over_r <= '0;
      for (int i = 0; i < NWIN; i++) stage_cyc_r[i] <= ns_to_cyc(longint'(WIN_NS_RESET[i]));
      stage_rate_r <= RATE_IN_W'(RATE_RESET);
      stage_inc_r <= INC_RESET;
      stage_bucket_r <= (BUCKET_W + 1)'(BUCKET_RESET);
      stage_ethertype_r <= ETHERTYPE_DEFAULT;
      stage_vlan_en_r <= 1'b0;
      stage_mtu_r <= 16'(MTU_STD);
      stage_tci_r <= '0;
      stage_da_r <= '0;
      stage_sa_r <= '0;
    end else begin
      if (state_r == C_CONVERT && ns_valid) begin
        stage_ns_r[window_index(i_word)]   <= i_wdata[NS_W-1:0];
        stage_over_r[window_index(i_word)] <= i_wdata[31:NS_W] != '0;
        stage_cyc_r[window_index(i_word)]  <= ns_cycles;
      end
      if (state_r == C_CONVERT && rate_valid) begin
        stage_rate_r <= rate_in;
        stage_inc_r  <= rate_inc;
      end
      if ((state_r == C_IDLE && i_start) || i_stage) begin
        unique case (i_word)
          W_BUCKET: begin
            stage_bucket_r <= (i_wdata[31:BUCKET_W] != '0) ? (BUCKET_W + 1)'(1 << BUCKET_W) :
                (BUCKET_W + 1)'(i_wdata[BUCKET_W-1:0]);
          end
          W_ETH_TYPE: begin
            stage_ethertype_r <= i_wdata[ETH_TYPE_LSB+:16];
            stage_vlan_en_r   <= i_wdata[ETH_VLAN_EN_BIT];
          end
          W_ETH_MTU: begin
            stage_mtu_r <= i_wdata[ETH_MTU_LSB+:16];
            stage_tci_r <= i_wdata[ETH_TCI_LSB+:16];
          end
          W_DA_LO: stage_da_r[31:0] <= i_wdata;
          W_DA_HI: stage_da_r[47:32] <= i_wdata[15:0];
          W_SA_LO: stage_sa_r[31:0] <= i_wdata;
          W_SA_HI: stage_sa_r[47:32] <= i_wdata[15:0];
          default: ;
        endcase
      end
    end
  end

  // ACTIVE CONFIGURATION
  logic [NWIN-1:0][NS_W-1:0] win_ns_r;
  logic [NWIN-1:0][CYCW_W-1:0] win_cyc_r;
  logic [RATE_W-1:0] rate_r;
  logic [INC_W-1:0] shaper_inc_r;
  logic [BUCKET_W-1:0] bucket_r;
  logic [15:0] ethertype_r;
  logic vlan_en_r;
  logic [15:0] tci_r;
  logic jumbo_r;
  logic [47:0] da_r;
  logic [47:0] sa_r;

  // CANDIDATE
  // The written group comes from its staged words and everything else from the active set.
  car_cfg_t [NCARRIER-1:0] cand_car_r;
  logic [NCARRIER-1:0][CAR_ANT_W-1:0] cand_ant_r;
  logic [15:0] cand_mtu_r;
  logic cand_vlan_en_r;
  logic cand_over_r;
  logic [NWIN-1:0][CYCW_W-1:0] cand_cyc_r;
  logic [RATE_IN_W-1:0] cand_rate_r;
  logic [BUCKET_W:0] cand_bucket_r;

  always_ff @(posedge i_clk) begin
    if (state_r == C_CHECK) begin
      for (int c = 0; c < NCARRIER; c++) begin
        if (i_word == car_word_index(c)) begin
          cand_car_r[c].prb <= i_wdata[CAR_PRB_LSB+:NPRB_W];
          cand_car_r[c].layers <= i_wdata[CAR_LAYERS_LSB+:CAR_LAYERS_W];
          cand_car_r[c].width <= i_wdata[CAR_MANT_LSB+:WIDTH_W];
          cand_ant_r[c] <= i_wdata[CAR_ANT_LSB+:CAR_ANT_W];
        end else begin
          cand_car_r[c] <= car_r[c].new_cfg;
          cand_ant_r[c] <= CAR_ANT_W'(NANT);
        end
      end
      for (int i = 0; i < NWIN; i++) begin
        if ((i_word == W_DL_PLAYOUT && i <= DL_PLAYOUT_IDX) ||
            (i_word == W_UL_GUARD && i >= UL_OPEN_IDX)) begin
          cand_cyc_r[i] <= stage_cyc_r[i];
        end else begin
          cand_cyc_r[i] <= win_cyc_r[i];
        end
      end
      cand_over_r <= (i_word == W_DL_PLAYOUT) ? (stage_over_r[DL_PLAYOUT_IDX:0] != '0) :
          (i_word == W_UL_GUARD) ? (stage_over_r[NWIN-1:UL_OPEN_IDX] != '0) : 1'b0;
      cand_rate_r <= (i_word == W_BUCKET) ? stage_rate_r : RATE_IN_W'(rate_r);
      cand_bucket_r <= (i_word == W_BUCKET) ? stage_bucket_r : (BUCKET_W + 1)'(bucket_r);
      cand_mtu_r <= (i_word == W_SA_HI) ? stage_mtu_r : jumbo_r ? 16'(MTU_JUMBO) : 16'(MTU_STD);
      cand_vlan_en_r <= (i_word == W_SA_HI) ? stage_vlan_en_r : vlan_en_r;
    end
  end

  gfh_csr_validate u_validate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (check_start_r),
      .i_car       (cand_car_r),
      .i_ant       (cand_ant_r),
      .i_mtu       (cand_mtu_r),
      .i_vlan_en   (cand_vlan_en_r),
      .i_ns_over   (cand_over_r),
      .i_dl_open   (cand_cyc_r[0]),
      .i_dl_close  (cand_cyc_r[1]),
      .i_dl_playout(cand_cyc_r[2]),
      .i_ul_open   (cand_cyc_r[3]),
      .i_ul_close  (cand_cyc_r[4]),
      .i_ul_txwin  (cand_cyc_r[5]),
      .i_ul_guard  (cand_cyc_r[6]),
      .i_rate_mbps (cand_rate_r),
      .i_bucket    (cand_bucket_r),
      .o_done      (check_done),
      .o_reason    (check_reason)
  );

  // APPLY
  logic accept;

  assign accept = (state_r == C_HOLD) && i_apply && checked_r && (reason_r == RSN_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_ns_r <= WIN_NS_RESET;
      for (int i = 0; i < NWIN; i++) win_cyc_r[i] <= ns_to_cyc(longint'(WIN_NS_RESET[i]));
      rate_r <= RATE_W'(RATE_RESET);
      shaper_inc_r <= INC_RESET;
      bucket_r <= BUCKET_W'(BUCKET_RESET);
      ethertype_r <= ETHERTYPE_DEFAULT;
      vlan_en_r <= 1'b0;
      tci_r <= '0;
      jumbo_r <= 1'b0;
      da_r <= '0;
      sa_r <= '0;
    end else if (accept) begin
      for (int i = 0; i < NWIN; i++) begin
        if ((i_word == W_DL_PLAYOUT && i <= DL_PLAYOUT_IDX) ||
            (i_word == W_UL_GUARD && i >= UL_OPEN_IDX)) begin
          win_ns_r[i]  <= stage_ns_r[i];
          win_cyc_r[i] <= stage_cyc_r[i];
        end
      end
      if (i_word == W_BUCKET) begin
        rate_r <= RATE_W'(stage_rate_r);
        shaper_inc_r <= stage_inc_r;
        bucket_r <= BUCKET_W'(stage_bucket_r);
      end
      if (i_word == W_SA_HI) begin
        ethertype_r <= stage_ethertype_r;
        vlan_en_r <= stage_vlan_en_r;
        tci_r <= stage_tci_r;
        jumbo_r <= stage_mtu_r == 16'(MTU_JUMBO);
        da_r <= stage_da_r;
        sa_r <= stage_sa_r;
      end
    end
  end

  // CARRIER SCHEDULE
  // A change made while locked takes effect two slots on, so the slots already being received
  // keep their configuration. Before lock it applies at once.
  for (genvar c = 0; c < NCARRIER; c++) begin : g_car
    slot_idx_t since_eff;
    logic      write;
    logic      settle;

    assign since_eff = slot_sub(i_tb.slot, car_r[c].eff_slot);
    assign write = accept && (i_word == car_word_index(c));
    assign settle = car_r[c].pending && i_tb.locked && since_eff != '0 &&
        since_eff < SLOT_W'(SLOT_PER_PERIOD / 2);
    assign o_car_load[c] = write || settle;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        car_r[c].old_cfg  <= CAR_RESET;
        car_r[c].new_cfg  <= CAR_RESET;
        car_r[c].eff_slot <= '0;
        car_r[c].pending  <= 1'b0;
      end else if (write) begin
        car_r[c].old_cfg  <= i_tb.locked ? car_r[c].new_cfg : cand_car_r[c];
        car_r[c].new_cfg  <= cand_car_r[c];
        car_r[c].eff_slot <= i_tb.locked ? slot_add(i_tb.slot, SLOT_W'(2)) : i_tb.slot;
        car_r[c].pending  <= i_tb.locked;
      end else if (settle) begin
        car_r[c].pending <= 1'b0;
      end
    end
  end

  // READ DATA
  always_comb begin
    o_rd_data = '0;
    unique case (i_word)
      W_CAR0: o_rd_data = car_word(car_r[0].new_cfg);
      W_CAR1: o_rd_data = car_word(car_r[1].new_cfg);
      W_DL_OPEN, W_DL_CLOSE, W_DL_PLAYOUT, W_UL_OPEN, W_UL_CLOSE, W_UL_TXWIN, W_UL_GUARD:
      o_rd_data = 32'(win_ns_r[window_index(i_word)]);
      W_RATE: o_rd_data = 32'(rate_r);
      W_BUCKET: o_rd_data = 32'(bucket_r);
      W_ETH_TYPE: begin
        o_rd_data[ETH_TYPE_LSB+:16] = ethertype_r;
        o_rd_data[ETH_VLAN_EN_BIT]  = vlan_en_r;
      end
      W_ETH_MTU: begin
        o_rd_data[ETH_MTU_LSB+:16] = jumbo_r ? 16'(MTU_JUMBO) : 16'(MTU_STD);
        o_rd_data[ETH_TCI_LSB+:16] = tci_r;
      end
      W_DA_LO: o_rd_data = da_r[31:0];
      W_DA_HI: o_rd_data = 32'(da_r[47:32]);
      W_SA_LO: o_rd_data = sa_r[31:0];
      W_SA_HI: o_rd_data = 32'(sa_r[47:32]);
      default: ;
    endcase
  end

  // OUTPUTS
  always_comb begin
    o_cfg = '0;
    o_cfg.dl_open = win_cyc_r[0];
    o_cfg.dl_close = win_cyc_r[1];
    o_cfg.dl_playout = win_cyc_r[2];
    o_cfg.ul_open = win_cyc_r[3];
    o_cfg.ul_close = win_cyc_r[4];
    o_cfg.ul_txwin = win_cyc_r[5];
    o_cfg.ul_guard = win_cyc_r[6];
    o_cfg.shaper_inc = shaper_inc_r;
    o_cfg.bucket_bytes = bucket_r;
    o_cfg.ethertype = ethertype_r;
    o_cfg.vlan_en = vlan_en_r;
    o_cfg.vlan_tci = tci_r;
    o_cfg.jumbo = jumbo_r;
    o_cfg.dst_mac = da_r;
    o_cfg.src_mac = sa_r;
  end

  assign o_car = car_r;

  // The time base pulses and the air-time counter are not used here
  logic unused_tb;
  assign unused_tb = ^{i_tb.now, i_tb.sym, i_tb.sym_start, i_tb.step};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == C_IDLE)
  else $error("gfh_csr_cfg: write started while busy");

  // Plain words bypass the sequence, so the CSR ends their access without it
  a_plain_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !is_plain(i_word))
  else $error("gfh_csr_cfg: plain word sent through the sequence");

  a_plain_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stage |-> is_plain(i_word) && state_r == C_IDLE)
  else $error("gfh_csr_cfg: staged word written during a sequence");

  a_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != C_IDLE) |-> $stable(
      {i_word, i_wdata}
  ))
  else $error("gfh_csr_cfg: word or data changed during a write");

  a_apply_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply |-> o_done)
  else $error("gfh_csr_cfg: apply before the write was processed");

  // The CSR refuses a carrier write while that carrier's change is pending
  a_car_change_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (i_word == W_CAR0 || i_word == W_CAR1) && i_tb.locked
      |-> !car_r[i_word == W_CAR1].pending)
  else $error("gfh_csr_cfg: carrier change while the previous one is pending");

  a_active_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (car_r[0].new_cfg.prb <= NPRB_W'(NPRB_MAX)) && (car_r[1].new_cfg.prb <= NPRB_W'(NPRB_MAX))
      && (rate_r <= RATE_W'(25000)) && (bucket_r != '0))
  else $error("gfh_csr_cfg: active configuration out of range");

  a_pending_needs_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (car_r[0].pending || car_r[1].pending) |-> i_tb.locked)
  else $error("gfh_csr_cfg: carrier change pending while unlocked");
`endif

endmodule
