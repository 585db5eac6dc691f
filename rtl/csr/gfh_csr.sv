// APB4 register block with configuration checks, weight access, counters and interrupts.
module gfh_csr
  import gfh_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_psel,
    input  logic                            i_penable,
    input  logic                            i_pwrite,
    input  logic           [APB_ADDR_W-1:0] i_paddr,
    input  logic           [          31:0] i_pwdata,
    input  logic           [           3:0] i_pstrb,
    input  logic           [           2:0] i_pprot,
    output logic           [          31:0] o_prdata,
    output logic                            o_pready,
    output logic                            o_pslverr,
    input  tb_state_t                       i_tb,
    output cfg_t                            o_cfg,
    output car_cfg_sched_t [  NCARRIER-1:0] o_car,
    output logic           [  NCARRIER-1:0] o_car_load,
    output logic                            o_dws_req,
    output logic                            o_uws_req,
    output logic                            o_ws_write,
    output logic           [     CAR_W-1:0] o_ws_carrier,
    output logic           [    BEAM_W-1:0] o_ws_beam,
    output logic           [     ANT_W-1:0] o_ws_ant,
    output logic           [          31:0] o_ws_wdata,
    input  logic                            i_dws_ack,
    input  logic                            i_uws_ack,
    input  logic           [          31:0] i_dws_rdata,
    input  logic           [          31:0] i_uws_rdata,
    output logic                            o_dws_commit_req,
    output logic                            o_uws_commit_req,
    output slot_idx_t                       o_ws_commit_slot,
    input  logic                            i_dws_commit_pending,
    input  logic                            i_uws_commit_pending,
    input  cnt_inc_t                        i_cnt_inc,
    input  logic           [     IRQ_W-1:0] i_irq_evt,
    output logic                            o_irq
);

  // REGISTERS
  typedef enum logic [3:0] {
    R_NONE,
    R_ID,
    R_CONFIG,
    R_DL_COMMIT,
    R_UL_COMMIT,
    R_STATUS,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_TIME_CYCLE,
    R_TIME_POS,
    R_COUNTER,
    R_BEAM_DL,
    R_BEAM_UL
  } reg_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_CONFIG,
    ST_TIME_POS,
    ST_WEIGHT,
    ST_DONE
  } state_e;

  localparam int unsigned WORD_ADDR_W = 14;  // byte address bits 15:2
  localparam int unsigned CFG_WORD_W = 5;  // byte address bits 6:2
  localparam logic [CFG_WORD_W-1:0] W_CAR0 = A_CAR_CFG0[6:2];
  localparam logic [CFG_WORD_W-1:0] W_CAR1 = A_CAR_CFG1[6:2];
  localparam int unsigned CNT_IDX_W = $clog2(NCNT);
  localparam logic [63:0] FRAME_MULT = 64'd3277;  // ceil(2^16 / 20), exact below 5,120
  localparam int unsigned FRAME_SHIFT = 16;

  function automatic reg_e decode(input logic [APB_ADDR_W-1:0] addr);
    reg_e sel;
    if (addr[1:0] != 2'b00) sel = R_NONE;
    else if (addr[17:16] == A_BEAM_DL[17:16]) sel = R_BEAM_DL;
    else if (addr[17:16] == A_BEAM_UL[17:16]) sel = R_BEAM_UL;
    else if (addr[17:9] == A_COUNTER[17:9]) sel = R_COUNTER;
    else begin
      unique case (addr)
        A_ID: sel = R_ID;
        A_CAR_CFG0, A_CAR_CFG1, A_WIN_DL_OPEN, A_WIN_DL_CLOSE, A_WIN_DL_PLAYOUT, A_WIN_UL_OPEN,
        A_WIN_UL_CLOSE, A_WIN_UL_TXWIN, A_WIN_UL_GUARD, A_SHAPER_RATE, A_SHAPER_BUCKET,
        A_ETH_TYPE, A_ETH_MTU, A_ETH_DA_LO, A_ETH_DA_HI, A_ETH_SA_LO, A_ETH_SA_HI:
        sel = R_CONFIG;
        A_BEAM_COMMIT: sel = R_DL_COMMIT;
        A_UL_BEAM_COMMIT: sel = R_UL_COMMIT;
        A_STATUS: sel = R_STATUS;
        A_IRQ_STATUS: sel = R_IRQ_STATUS;
        A_IRQ_ENABLE: sel = R_IRQ_ENABLE;
        A_TIME_CYCLE: sel = R_TIME_CYCLE;
        A_TIME_POS: sel = R_TIME_POS;
        default: sel = R_NONE;
      endcase
    end
    return sel;
  endfunction

  // APB REQUEST
  state_e state_r;
  reg_e reg_r;
  logic write_r;
  logic strobe_ok_r;
  logic [WORD_ADDR_W-1:0] word_addr_r;
  logic [31:0] wdata_r;
  logic error_r;
  logic commit_error_r;
  logic car_error_r;
  logic [31:0] prdata_r;
  logic access;
  logic done_write;

  assign access = i_psel && i_penable && (state_r == ST_IDLE);
  assign done_write = (state_r == ST_DONE) && write_r && !error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_r <= R_NONE;
      write_r <= 1'b0;
      strobe_ok_r <= 1'b0;
      word_addr_r <= '0;
      wdata_r <= '0;
    end else if (access) begin
      reg_r <= decode(i_paddr);
      write_r <= i_pwrite;
      strobe_ok_r <= i_pstrb == 4'hF;
      word_addr_r <= i_paddr[WORD_ADDR_W+1:2];
      wdata_r <= i_pwdata;
    end
  end

  // SEQUENCE
  logic cfg_start_r;
  logic cfg_done;
  logic cfg_checked;
  logic cfg_plain;
  reason_e cfg_reason;
  logic [31:0] cfg_rd_data;
  logic pos_start_r;
  logic pos_valid;
  logic [31:0] time_pos_word;
  logic weight_ack;
  logic [31:0] weight_rdata;
  logic [31:0] read_word;
  logic bad_target;
  car_cfg_sched_t [NCARRIER-1:0] car_sched;
  logic car_refused;

  assign weight_ack = (reg_r == R_BEAM_UL) ? i_uws_ack : i_dws_ack;
  assign weight_rdata = (reg_r == R_BEAM_UL) ? i_uws_rdata : i_dws_rdata;
  assign bad_target = wdata_r[SLOT_W-1:0] >= SLOT_W'(SLOT_PER_PERIOD);

  // A carrier write while its previous change is pending is refused without a check, because the
  // carrier schedule holds only the old and the new configuration.
  assign car_refused = (word_addr_r[CFG_WORD_W-1:0] == W_CAR0 && car_sched[0].pending) ||
      (word_addr_r[CFG_WORD_W-1:0] == W_CAR1 && car_sched[1].pending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      error_r <= 1'b0;
      commit_error_r <= 1'b0;
      car_error_r <= 1'b0;
      prdata_r <= '0;
      cfg_start_r <= 1'b0;
      pos_start_r <= 1'b0;
    end else begin
      cfg_start_r <= 1'b0;
      pos_start_r <= 1'b0;

      unique case (state_r)
        ST_IDLE: begin
          if (access) begin
            state_r <= ST_DECODE;
            error_r <= 1'b0;
            commit_error_r <= 1'b0;
            car_error_r <= 1'b0;
            prdata_r <= '0;
          end
        end

        ST_DECODE: begin
          state_r <= ST_DONE;
          if (reg_r == R_NONE || (write_r && !strobe_ok_r)) begin
            error_r <= 1'b1;
          end else if (!write_r) begin
            unique case (reg_r)
              R_BEAM_DL, R_BEAM_UL: state_r <= ST_WEIGHT;
              R_TIME_POS: begin
                pos_start_r <= 1'b1;
                state_r <= ST_TIME_POS;
              end
              default: prdata_r <= read_word;
            endcase
          end else begin
            unique case (reg_r)
              R_ID, R_STATUS, R_TIME_CYCLE, R_TIME_POS: error_r <= 1'b1;
              R_CONFIG: begin
                if (car_refused) begin
                  error_r <= 1'b1;
                  car_error_r <= 1'b1;
                end else if (!cfg_plain) begin
                  cfg_start_r <= 1'b1;
                  state_r <= ST_CONFIG;
                end
              end
              R_DL_COMMIT: begin
                error_r <= i_dws_commit_pending || bad_target;
                commit_error_r <= i_dws_commit_pending;
              end
              R_UL_COMMIT: begin
                error_r <= i_uws_commit_pending || bad_target;
                commit_error_r <= i_uws_commit_pending;
              end
              R_BEAM_DL: begin
                error_r <= i_dws_commit_pending;
                commit_error_r <= i_dws_commit_pending;
                if (!i_dws_commit_pending) state_r <= ST_WEIGHT;
              end
              R_BEAM_UL: begin
                error_r <= i_uws_commit_pending;
                commit_error_r <= i_uws_commit_pending;
                if (!i_uws_commit_pending) state_r <= ST_WEIGHT;
              end
              default: ;
            endcase
          end
        end

        ST_CONFIG: if (cfg_done) state_r <= ST_DONE;

        ST_TIME_POS: begin
          if (pos_valid) begin
            prdata_r <= time_pos_word;
            state_r  <= ST_DONE;
          end
        end

        ST_WEIGHT: begin
          if (weight_ack) begin
            if (!write_r) prdata_r <= weight_rdata;
            state_r <= ST_DONE;
          end
        end

        ST_DONE: state_r <= ST_IDLE;

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // CONFIGURATION
  gfh_csr_cfg u_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tb      (i_tb),
      .i_start   (cfg_start_r),
      .i_word    (word_addr_r[CFG_WORD_W-1:0]),
      .i_wdata   (wdata_r),
      .o_done    (cfg_done),
      .o_checked (cfg_checked),
      .o_reason  (cfg_reason),
      .i_apply   (done_write && reg_r == R_CONFIG && !cfg_plain),
      .o_plain   (cfg_plain),
      .i_stage   (done_write && reg_r == R_CONFIG && cfg_plain),
      .o_rd_data (cfg_rd_data),
      .o_cfg     (o_cfg),
      .o_car     (car_sched),
      .o_car_load(o_car_load)
  );

  assign o_car = car_sched;

  // TIME POSITION
  // The frame is slot / 20, taken with a constant multiply from a snapshot of the time base.
  slot_idx_t pos_slot_r;
  logic [SYM_W-1:0] pos_sym_r;
  logic [FRAME_W-1:0] pos_frame;
  logic [SLOT_W-1:0] slot_in_frame;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DECODE) begin
      pos_slot_r <= i_tb.slot;
      pos_sym_r  <= i_tb.sym;
    end
  end

  gfh_const_mult #(
      .IN_W (SLOT_W),
      .OUT_W(FRAME_W),
      .SHIFT(FRAME_SHIFT),
      .MULT (FRAME_MULT)
  ) u_pos_frame (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pos_start_r),
      .i_x    (pos_slot_r),
      .o_valid(pos_valid),
      .o_y    (pos_frame)
  );

  always_comb begin
    slot_in_frame = pos_slot_r - (SLOT_W'(pos_frame) << 4) - (SLOT_W'(pos_frame) << 2);
    time_pos_word = '0;
    time_pos_word[TIME_POS_FRAME_LSB+:FRAME_W] = pos_frame;
    time_pos_word[TIME_POS_SUBFRAME_LSB+:SUBFRAME_W] = SUBFRAME_W'(slot_in_frame >> 1);
    time_pos_word[TIME_POS_SLOT_BIT] = slot_in_frame[0];
    time_pos_word[TIME_POS_SYM_LSB+:SYM_W] = pos_sym_r;
  end

  // STATUS AND INTERRUPTS
  logic [7:0] status_reason_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic cfg_reject;
  logic irq_r;

  assign cfg_reject = done_write && reg_r == R_CONFIG && cfg_checked && cfg_reason != RSN_NONE;

  // An event in the cycle of a write-1-to-clear wins
  always_comb begin
    irq_set = i_irq_evt;
    irq_set[IRQ_CFG_REJECT] = i_irq_evt[IRQ_CFG_REJECT] || cfg_reject;
    irq_set[IRQ_COMMIT_ERR] = i_irq_evt[IRQ_COMMIT_ERR] || (state_r == ST_DONE && commit_error_r);
    irq_set[IRQ_CAR_PENDING] = i_irq_evt[IRQ_CAR_PENDING] || (state_r == ST_DONE && car_error_r);
    irq_clear = (done_write && reg_r == R_IRQ_STATUS) ? wdata_r[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_reason_r <= RSN_NONE;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      if (done_write && reg_r == R_CONFIG && cfg_checked) status_reason_r <= cfg_reason;
      else if (state_r == ST_DONE && commit_error_r) status_reason_r <= RSN_COMMIT_PENDING;
      else if (state_r == ST_DONE && car_error_r) status_reason_r <= RSN_CAR_PENDING;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (done_write && reg_r == R_IRQ_ENABLE) irq_enable_r <= wdata_r[IRQ_W-1:0];
      irq_r <= (irq_status_r & irq_enable_r) != '0;
    end
  end

  assign o_irq = irq_r;

  // COUNTERS
  logic [CNT_IDX_W-1:0] cnt_idx;
  logic [31:0] cnt_rd_data;

  assign cnt_idx = word_addr_r[CNT_IDX_W-1:0];

  gfh_counters u_counters (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_inc      (i_cnt_inc),
      .i_clear    (done_write && reg_r == R_COUNTER),
      .i_clear_idx(cnt_idx),
      .i_rd_idx   (cnt_idx),
      .o_rd_data  (cnt_rd_data)
  );

  // BEAM COMMIT TARGETS
  slot_idx_t dl_target_r;
  slot_idx_t ul_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_target_r <= '0;
      ul_target_r <= '0;
    end else begin
      if (done_write && reg_r == R_DL_COMMIT) dl_target_r <= wdata_r[SLOT_W-1:0];
      if (done_write && reg_r == R_UL_COMMIT) ul_target_r <= wdata_r[SLOT_W-1:0];
    end
  end

  // READ DATA
  always_comb begin
    read_word = '0;
    unique case (reg_r)
      R_ID: read_word = ID_VALUE;
      R_CONFIG: read_word = cfg_rd_data;
      R_DL_COMMIT: begin
        read_word[COMMIT_SLOT_LSB+:SLOT_W] = dl_target_r;
        read_word[COMMIT_PENDING_BIT] = i_dws_commit_pending;
      end
      R_UL_COMMIT: begin
        read_word[COMMIT_SLOT_LSB+:SLOT_W] = ul_target_r;
        read_word[COMMIT_PENDING_BIT] = i_uws_commit_pending;
      end
      R_STATUS: begin
        read_word[STATUS_REASON_LSB+:8] = status_reason_r;
        read_word[STATUS_LOCKED_BIT] = i_tb.locked;
        read_word[STATUS_DL_PENDING_BIT] = i_dws_commit_pending;
        read_word[STATUS_UL_PENDING_BIT] = i_uws_commit_pending;
        for (int c = 0; c < NCARRIER; c++) begin
          read_word[STATUS_CAR_PENDING_LSB+c] = car_sched[c].pending;
        end
      end
      R_IRQ_STATUS: read_word = 32'(irq_status_r);
      R_IRQ_ENABLE: read_word = 32'(irq_enable_r);
      R_TIME_CYCLE: read_word = 32'(i_tb.now);
      R_COUNTER: read_word = cnt_rd_data;
      default: ;
    endcase
  end

  // OUTPUTS
  assign o_prdata = prdata_r;
  assign o_pready = state_r == ST_DONE;
  assign o_pslverr = (state_r == ST_DONE) && error_r;

  assign o_dws_req = (state_r == ST_WEIGHT) && (reg_r == R_BEAM_DL);
  assign o_uws_req = (state_r == ST_WEIGHT) && (reg_r == R_BEAM_UL);
  assign o_ws_write = write_r;
  assign o_ws_carrier = word_addr_r[BEAM_CAR_BIT-2];
  assign o_ws_beam = word_addr_r[BEAM_ID_LSB-2+:BEAM_W];
  assign o_ws_ant = word_addr_r[BEAM_ANT_LSB-2+:ANT_W];
  assign o_ws_wdata = wdata_r;

  assign o_dws_commit_req = done_write && (reg_r == R_DL_COMMIT);
  assign o_uws_commit_req = done_write && (reg_r == R_UL_COMMIT);
  assign o_ws_commit_slot = wdata_r[SLOT_W-1:0];

  // PPROT is not used, and the time base pulses are not registers
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_tb.sym_start, i_tb.step};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Longest accesses in cycles with PREADY low. A weight access meets at most one burst of four
  // consumer reads, because the consumers read at most four rows per 24 cycles.
  localparam int unsigned WAIT_MAX = 29;  // WIN_DL_PLAYOUT or WIN_UL_GUARD write
  localparam int unsigned WEIGHT_WAIT_MAX = 12;
  int unsigned wait_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_pready || !(i_psel && i_penable)) wait_cycles_r <= 0;
    else wait_cycles_r <= wait_cycles_r + 1;
  end

  a_pready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles_r <= WAIT_MAX)
  else $error("gfh_csr: PREADY low for more than %0d cycles", WAIT_MAX);

  a_weight_pready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) && (reg_r == R_BEAM_DL || reg_r == R_BEAM_UL)
      |-> wait_cycles_r <= WEIGHT_WAIT_MAX)
  else $error("gfh_csr: weight access with PREADY low for more than %0d cycles", WEIGHT_WAIT_MAX);

  a_car_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) car_error_r |-> error_r && !cfg_start_r)
  else $error("gfh_csr: refused carrier write started a check");

  a_apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && i_penable && !o_pready) |=> (i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || $stable(
      i_pwdata
  ))))
  else $error("gfh_csr: APB master changed an access before PREADY");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> (i_psel && i_penable))
  else $error("gfh_csr: PREADY outside an access phase");

  a_dws_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dws_req && !i_dws_ack) |=> (o_dws_req && $stable(
      {o_ws_write, o_ws_carrier, o_ws_beam, o_ws_ant, o_ws_wdata}
  )))
  else $error("gfh_csr: DL weight request dropped before its acknowledge");

  a_uws_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_uws_req && !i_uws_ack) |=> (o_uws_req && $stable(
      {o_ws_write, o_ws_carrier, o_ws_beam, o_ws_ant, o_ws_wdata}
  )))
  else $error("gfh_csr: UL weight request dropped before its acknowledge");

  a_dws_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dws_ack |-> o_dws_req)
  else $error("gfh_csr: DL weight acknowledge without a request");

  a_uws_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_uws_ack |-> o_uws_req)
  else $error("gfh_csr: UL weight acknowledge without a request");

  a_dl_commit_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dws_commit_req |=> i_dws_commit_pending)
  else $error("gfh_csr: DL commit request not seen as pending");

  a_ul_commit_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_uws_commit_req |=> i_uws_commit_pending)
  else $error("gfh_csr: UL commit request not seen as pending");

  a_no_weight_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ws_write |-> !(o_dws_req && i_dws_commit_pending) && !(o_uws_req && i_uws_commit_pending))
  else $error("gfh_csr: weight write while a commit is pending");
`endif

endmodule
