// Uplink capture, from radio RX beats to combined and compressed PRBs in the capture buffer.
module gfh_ul_capture
  import gfh_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input tb_state_t                     i_tb,
    input car_cfg_sched_t [NCARRIER-1:0] i_car,
    input logic                          i_jumbo,
    input logic                          i_vlan_en,

    // RADIO RX
    input  logic                    i_rrx_tvalid,
    input  logic [      BEAT_W-1:0] i_rrx_tdata,
    input  logic                    i_rrx_tlast,
    input  logic [RADIO_USER_W-1:0] i_rrx_tuser,
    output logic                    o_rrx_tready,

    // UL SECTION TABLE
    output logic                     o_cons_valid,
    output slot_idx_t                o_cons_slot,
    output logic        [ SYM_W-1:0] o_open_sym,
    output logic                     o_lk_req,
    output logic        [ CAR_W-1:0] o_lk_carrier,
    output slot_idx_t                o_lk_slot,
    output logic        [ SYM_W-1:0] o_lk_sym,
    output logic        [ PRB_W-1:0] o_lk_prb,
    input  sect_entry_t [NLAYER-1:0] i_lk_entry,

    // UL WEIGHT STORE
    output logic                         o_ws_req,
    output logic      [       CAR_W-1:0] o_ws_carrier,
    output logic      [      BEAM_W-1:0] o_ws_beam,
    input  logic      [WEIGHT_ROW_W-1:0] i_ws_row,
    output logic                         o_ws_boundary,
    output slot_idx_t                    o_ws_boundary_slot,

    // COMBINER
    output logic                                         o_cb_valid,
    output logic                                         o_cb_first,
    output logic [RE_PER_BEAT-1:0][  RE_W-1:0]           o_cb_x,
    output logic [RE_PER_BEAT-1:0][NLAYER-1:0][RE_W-1:0] o_cb_w,
    output logic [ RADIO_USER_W:0]                       o_cb_user,
    input  logic                                         i_cb_valid,
    input  logic [     NLAYER-1:0][  RE_W-1:0]           i_cb_y,
    input  logic [ RADIO_USER_W:0]                       i_cb_user,

    // SCHEDULER
    output logic                      o_cap_start,
    output logic       [   CAR_W-1:0] o_cap_start_carrier,
    output sym_idx_t                  o_cap_start_sym,
    output cap_cfg_t                  o_cap_start_cfg,
    output half_prbs_t [NCARRIER-1:0] o_progress,
    output half_syms_t [NCARRIER-1:0] o_progress_sym,
    output logic                      o_flush,

    // BUFFER READ
    input  logic                i_buf_req,
    input  logic [STREAM_W-1:0] i_buf_stream,
    input  logic                i_buf_parity,
    input  logic [   PRB_W-1:0] i_buf_prb,
    input  logic [         2:0] i_buf_word,
    output logic                o_buf_gnt,
    output logic [   MAC_W-1:0] o_buf_data,

    output cnt_inc_t o_cnt_inc
);

  localparam int unsigned SC_W = $clog2(SC_PER_PRB);
  localparam int unsigned LAYER_CNT_W = 3;
  localparam int unsigned WORDS_PER_PRB = 6;
  localparam int unsigned BUF_ADDR_W = $clog2(NPRB_MAX * WORDS_PER_PRB);
  localparam sym_idx_t HALF_PERIOD_SYM = sym_idx_t'(SYM_PER_PERIOD / 2);

  // Cycle, counted from a PRB's first beat in the input register, from which all 4 weight rows
  // of the PRB are in the staging registers. The data waits one cycle longer.
  localparam int unsigned ROWS_READY = 1 + SECT_LK_LAT + 1 + (NLAYER - 1) + WS_RD_LAT + 1;
  localparam int unsigned DATA_DELAY = ROWS_READY + 1;

  // First delay-line stage whose beats carry the decision on their own carrier-symbol. A first
  // beat sits in stage 3 when its decision lands in the carrier's context, so every beat entering
  // stage 4 reads the context of its own packet, and the beats of the packet before it have all
  // passed.
  localparam int unsigned TAG_STAGE = 4;
  localparam int unsigned TAG_DEPTH = DATA_DELAY - TAG_STAGE;

  // Tag carried through the combiner as its user bits, equal on both beats of a subcarrier
  typedef struct packed {
    logic               capture;
    logic               sc_last;
    logic [CAR_W-1:0]   carrier;
    logic               parity;
    logic [WIDTH_W-1:0] width;
  } cb_tag_t;

  // Latest carrier-symbol decided, per carrier
  typedef struct packed {
    logic              capture;
    logic              parity;
    logic [NPRB_W-1:0] prb;
  } sym_ctx_t;

  // Captured carrier-symbol, per carrier and buffer half
  typedef struct packed {
    logic [LAYER_CNT_W-1:0] layers;
    logic [WIDTH_W-1:0]     width;
  } half_ctx_t;

  typedef struct packed {
    logic              prb_start;  // antennas 0-3 of subcarrier 0
    logic              half;       // antennas 4-7
    logic              sc_last;
    logic [CAR_W-1:0]  carrier;
    logic [PRB_W-1:0]  prb;
    logic [BEAT_W-1:0] data;
  } beat_t;

  // RADIO INPUT
  // The PHY cannot be held, so ready follows the reset alone.
  assign o_rrx_tready = i_rst_n;

  // After reset, beats are dropped until the stream has been idle for a cycle or has ended a
  // packet, because the rest of a packet cut by the reset cannot be placed. The beat counters hold
  // on the dropped beats, so the first beat taken starts a packet.
  logic             synced_r;
  logic             in_sym_r;
  logic             half_r;
  logic [ SC_W-1:0] sc_r;
  logic [PRB_W-1:0] prb_r;
  logic [CAR_W-1:0] in_carrier_r;
  logic [CAR_W-1:0] beat_carrier;

  assign beat_carrier = in_sym_r ? in_carrier_r : i_rrx_tuser[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r <= 1'b0;
      in_sym_r <= 1'b0;
      half_r   <= 1'b0;
      sc_r     <= '0;
      prb_r    <= '0;
    end else if (!i_rrx_tvalid) begin
      synced_r <= 1'b1;
    end else begin
      if (i_rrx_tlast) begin
        synced_r <= 1'b1;
        in_sym_r <= 1'b0;
        half_r   <= 1'b0;
        sc_r     <= '0;
        prb_r    <= '0;
      end else if (synced_r) begin
        in_sym_r <= 1'b1;
        half_r   <= !half_r;
        if (half_r) begin
          if (sc_r == SC_W'(SC_PER_PRB - 1)) begin
            sc_r <= '0;
            if (prb_r != '1) prb_r <= prb_r + 1'b1;
          end else begin
            sc_r <= sc_r + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rrx_tvalid && !in_sym_r) in_carrier_r <= i_rrx_tuser[0];
  end

  // INPUT REGISTER
  logic              pipe_valid_r     [DATA_DELAY];
  beat_t             pipe_r           [DATA_DELAY];
  logic              beat_sym_first_r;
  logic  [SYM_W-1:0] beat_user_sym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < DATA_DELAY; s++) pipe_valid_r[s] <= 1'b0;
    end else begin
      pipe_valid_r[0] <= i_rrx_tvalid && synced_r;
      for (int s = 1; s < DATA_DELAY; s++) pipe_valid_r[s] <= pipe_valid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[0].prb_start <= (sc_r == '0) && !half_r;
    pipe_r[0].half <= half_r;
    pipe_r[0].sc_last <= (sc_r == SC_W'(SC_PER_PRB - 1));
    pipe_r[0].carrier <= beat_carrier;
    pipe_r[0].prb <= prb_r;
    pipe_r[0].data <= i_rrx_tdata;
    beat_sym_first_r <= !in_sym_r;
    beat_user_sym_r <= i_rrx_tuser[RADIO_USER_W-1-:SYM_W];
    for (int s = 1; s < DATA_DELAY; s++) pipe_r[s] <= pipe_r[s-1];
  end

  // BEAT TAGS
  // Entry s belongs to delay-line stage TAG_STAGE + s
  logic                  tag_capture_r[TAG_DEPTH];  // captured and inside the width
  logic                  tag_parity_r [TAG_DEPTH];

  // AIR SYMBOL JUST ENDED
  // Sampled alongside each beat, so a first beat in the cycle of the symbol strobe maps to the
  // symbol that the strobe closed.
  logic                  locked_r;
  slot_idx_t             ended_slot_r;
  logic      [SYM_W-1:0] ended_sym_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r     <= 1'b0;
      ended_slot_r <= '0;
      ended_sym_r  <= '0;
    end else begin
      locked_r <= i_tb.locked;
      if (i_tb.sym == '0) begin
        ended_slot_r <= slot_sub(i_tb.slot, slot_idx_t'(1));
        ended_sym_r  <= SYM_W'(SYM_PER_SLOT - 1);
      end else begin
        ended_slot_r <= i_tb.slot;
        ended_sym_r  <= i_tb.sym - 1'b1;
      end
    end
  end

  // DELIVERY WINDOW
  // A symbol's delivery must start within RX_WINDOW cycles of the strobe. The packet of carrier 1
  // may start later when it follows an in-window packet of carrier 0 in the same symbol period.
  localparam int unsigned RX_WINDOW = 4096;
  localparam int unsigned SINCE_W = $clog2(RX_WINDOW + 2);

  logic [SINCE_W-1:0] since_strobe_r;
  logic               carrier0_in_window_r;
  logic               in_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_strobe_r <= SINCE_W'(RX_WINDOW + 1);
    else if (i_tb.sym_start) since_strobe_r <= '0;
    else if (since_strobe_r != SINCE_W'(RX_WINDOW + 1)) since_strobe_r <= since_strobe_r + 1'b1;
  end

  // The cycle counter and the antenna field of tuser are not needed here.
  logic unused_inputs;
  assign unused_inputs = ^{i_tb.now, i_rrx_tuser[ANT_W:1]};

  assign o_cons_valid  = locked_r;
  assign o_cons_slot   = ended_slot_r;
  assign o_open_sym    = ended_sym_r + 1'b1;

  // CAPTURE DECISION
  logic                 sym_first;
  logic     [CAR_W-1:0] first_carrier;
  car_cfg_t             first_car;
  cap_cfg_t             first_cfg;
  sym_idx_t             first_idx;

  assign sym_first = pipe_valid_r[0] && beat_sym_first_r;
  assign first_carrier = pipe_r[0].carrier;
  assign first_car = car_cfg_for_slot(i_car[first_carrier], ended_slot_r);
  assign in_window = (since_strobe_r <= SINCE_W'(RX_WINDOW)) ||
      ((first_carrier == CAR_W'(1)) && carrier0_in_window_r);

  // Take the MTU and the tag setting together with the carrier settings, so that an ETH_MTU or
  // ETH_TYPE change never resizes the packets of a carrier-symbol whose capture has started.
  assign first_cfg = '{car: first_car, jumbo: i_jumbo, vlan: i_vlan_en};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) carrier0_in_window_r <= 1'b0;
    else if (i_tb.sym_start) carrier0_in_window_r <= 1'b0;
    else if (sym_first) carrier0_in_window_r <= (first_carrier == '0) && in_window;
  end

  assign first_idx = sym_idx_t'({ended_slot_r, 4'b0000}) - sym_idx_t'({ended_slot_r, 1'b0}) +
      sym_idx_t'(ended_sym_r);

  logic                     dec1_valid_r;
  logic                     dec1_step_r;
  logic                     dec1_ok_r;
  logic      [   CAR_W-1:0] dec1_carrier_r;
  slot_idx_t                dec1_slot_r;
  logic      [   SYM_W-1:0] dec1_sym_r;
  sym_idx_t                 dec1_idx_r;
  cap_cfg_t                 dec1_cfg_r;
  logic                     dec2_valid_r;
  logic                     dec2_step_r;
  logic                     dec2_ok_r;
  logic      [   CAR_W-1:0] dec2_carrier_r;
  slot_idx_t                dec2_slot_r;
  logic      [   SYM_W-1:0] dec2_sym_r;
  sym_idx_t                 dec2_idx_r;
  cap_cfg_t                 dec2_cfg_r;
  sym_idx_t                 dec2_dist_r;
  logic                     dec2_has_last_r;
  sym_idx_t                 last_idx_r      [NCARRIER];
  logic      [NCARRIER-1:0] last_valid_r;
  logic                     capture;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec1_valid_r <= 1'b0;
      dec1_step_r  <= 1'b0;
      dec2_valid_r <= 1'b0;
      dec2_step_r  <= 1'b0;
    end else begin
      dec1_valid_r <= sym_first;
      dec1_step_r  <= i_tb.step;
      dec2_valid_r <= dec1_valid_r;
      dec2_step_r  <= dec1_step_r || i_tb.step;
    end
  end

  always_ff @(posedge i_clk) begin
    dec1_ok_r <= locked_r && in_window && (beat_user_sym_r == ended_sym_r) && (first_car.prb != '0);
    dec1_carrier_r <= first_carrier;
    dec1_slot_r <= ended_slot_r;
    dec1_sym_r <= ended_sym_r;
    dec1_idx_r <= first_idx;
    dec1_cfg_r <= first_cfg;
    dec2_ok_r <= dec1_ok_r;
    dec2_carrier_r <= dec1_carrier_r;
    dec2_slot_r <= dec1_slot_r;
    dec2_sym_r <= dec1_sym_r;
    dec2_idx_r <= dec1_idx_r;
    dec2_cfg_r <= dec1_cfg_r;
    dec2_dist_r <= sym_sub(dec1_idx_r, last_idx_r[dec1_carrier_r]);
    dec2_has_last_r <= last_valid_r[dec1_carrier_r];
  end

  // A symbol index that is not ahead of the last one captured on the carrier would land in a
  // buffer half that may still hold packets of that symbol, so it is discarded.
  // A carrier-symbol whose decision meets a step was mapped with the time before the step, and its
  // capture start would reach the scheduler after the flush and after the section table has moved
  // on. It is discarded to keep its sections from being lost uncounted.
  assign capture = dec2_ok_r && !dec2_step_r && !i_tb.step && (!dec2_has_last_r ||
      (dec2_dist_r != '0 && dec2_dist_r < HALF_PERIOD_SYM));

  // CARRIER-SYMBOL CONTEXT
  sym_ctx_t              ctx_r           [NCARRIER];
  half_ctx_t             half_ctx_r      [NCARRIER] [CAP_HALVES];
  logic                  cap_start_r;
  logic      [CAR_W-1:0] cap_carrier_r;
  sym_idx_t              cap_sym_r;
  cap_cfg_t              cap_cfg_r;
  logic                  discard_r;
  logic                  boundary_r;
  logic                  boundary_seen_r;
  slot_idx_t             boundary_slot_r;
  logic                  flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NCARRIER; c++) begin
        ctx_r[c] <= '0;
        for (int h = 0; h < CAP_HALVES; h++) half_ctx_r[c][h] <= '0;
        last_idx_r[c] <= '0;
      end
      last_valid_r <= '0;
      cap_start_r <= 1'b0;
      cap_carrier_r <= '0;
      cap_sym_r <= '0;
      cap_cfg_r <= '0;
      discard_r <= 1'b0;
      boundary_r <= 1'b0;
      boundary_seen_r <= 1'b0;
      boundary_slot_r <= '0;
      flush_r <= 1'b0;
    end else begin
      cap_start_r <= dec2_valid_r && capture;
      discard_r <= dec2_valid_r && !capture;
      boundary_r <= 1'b0;
      flush_r <= i_tb.step;
      if (dec2_valid_r) begin
        ctx_r[dec2_carrier_r] <= '{
            capture: capture,
            parity: dec2_idx_r[0],
            prb: dec2_cfg_r.car.prb
        };
        cap_carrier_r <= dec2_carrier_r;
        cap_sym_r <= dec2_idx_r;
        cap_cfg_r <= dec2_cfg_r;
        if (capture) begin
          half_ctx_r[dec2_carrier_r][dec2_idx_r[0]] <= '{
              layers: dec2_cfg_r.car.layers,
              width: dec2_cfg_r.car.width
          };
          last_idx_r[dec2_carrier_r] <= dec2_idx_r;
          last_valid_r[dec2_carrier_r] <= 1'b1;
          if (dec2_sym_r == '0 && (!boundary_seen_r || boundary_slot_r != dec2_slot_r)) begin
            boundary_r      <= 1'b1;
            boundary_seen_r <= 1'b1;
            boundary_slot_r <= dec2_slot_r;
          end
        end
      end
    end
  end

  assign o_cap_start         = cap_start_r;
  assign o_cap_start_carrier = cap_carrier_r;
  assign o_cap_start_sym     = cap_sym_r;
  assign o_cap_start_cfg     = cap_cfg_r;
  assign o_ws_boundary       = boundary_r;
  assign o_ws_boundary_slot  = boundary_slot_r;
  assign o_flush             = flush_r;

  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[C_UL_SYM_DISCARD] = CNT_INC_W'(discard_r);
  end

  // SECTION LOOKUP, ONE PER PRB
  // PRB 0 is looked up before the decision is known. Later PRBs only while the carrier-symbol is
  // captured and inside its carrier's width.
  logic      [CAR_W-1:0] cur_carrier_r;
  slot_idx_t             cur_slot_r;
  logic      [SYM_W-1:0] cur_sym_r;
  logic                  lk_wanted;

  assign lk_wanted = pipe_valid_r[0] && pipe_r[0].prb_start &&
      (pipe_r[0].prb < PRB_W'(NPRB_MAX)) && (beat_sym_first_r ||
      (ctx_r[cur_carrier_r].capture && (NPRB_W'(pipe_r[0].prb) < ctx_r[cur_carrier_r].prb)));

  always_ff @(posedge i_clk) begin
    if (sym_first) begin
      cur_carrier_r <= first_carrier;
      cur_slot_r    <= ended_slot_r;
      cur_sym_r     <= ended_sym_r;
    end
  end

  logic                        lk_req_r;
  logic      [      CAR_W-1:0] lk_carrier_r;
  slot_idx_t                   lk_slot_r;
  logic      [      SYM_W-1:0] lk_sym_r;
  logic      [      PRB_W-1:0] lk_prb_r;
  logic      [SECT_LK_LAT-1:0] lk_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_req_r  <= 1'b0;
      lk_wait_r <= '0;
    end else begin
      lk_req_r  <= lk_wanted;
      lk_wait_r <= {lk_wait_r[SECT_LK_LAT-2:0], lk_req_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_wanted) begin
      lk_carrier_r <= beat_sym_first_r ? first_carrier : cur_carrier_r;
      lk_slot_r    <= beat_sym_first_r ? ended_slot_r : cur_slot_r;
      lk_sym_r     <= beat_sym_first_r ? ended_sym_r : cur_sym_r;
      lk_prb_r     <= pipe_r[0].prb;
    end
  end

  assign o_lk_req     = lk_req_r;
  assign o_lk_carrier = lk_carrier_r;
  assign o_lk_slot    = lk_slot_r;
  assign o_lk_sym     = lk_sym_r;
  assign o_lk_prb     = lk_prb_r;

  // WEIGHT ROW FETCH, ONE LAYER PER CYCLE
  logic                                          lk_resp;
  sect_entry_t [   NLAYER-1:0]                   entry_r;
  logic                                          fetch_active_r;
  logic        [  LAYER_W-1:0]                   fetch_layer_r;
  logic                                          ws_req_r;
  logic        [   BEAM_W-1:0]                   ws_beam_r;
  logic        [  LAYER_W-1:0]                   ws_layer_r;
  logic        [WS_RD_LAT-1:0]                   row_wait_r;
  logic        [  LAYER_W-1:0]                   row_layer_r    [WS_RD_LAT];
  logic        [   NLAYER-1:0][WEIGHT_ROW_W-1:0] staged_row_r;

  assign lk_resp = lk_wait_r[SECT_LK_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_active_r <= 1'b0;
      ws_req_r <= 1'b0;
      row_wait_r <= '0;
    end else begin
      row_wait_r <= {row_wait_r[WS_RD_LAT-2:0], ws_req_r};
      if (lk_resp) begin
        fetch_active_r <= 1'b1;
        ws_req_r <= i_lk_entry[0].alloc;
      end else if (fetch_active_r) begin
        fetch_active_r <= (fetch_layer_r != LAYER_W'(NLAYER - 1));
        ws_req_r <= entry_r[fetch_layer_r].alloc;
      end else begin
        ws_req_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_resp) begin
      entry_r <= i_lk_entry;
      fetch_layer_r <= LAYER_W'(1);
      ws_beam_r <= i_lk_entry[0].beam_id;
      ws_layer_r <= '0;
    end else if (fetch_active_r) begin
      fetch_layer_r <= fetch_layer_r + 1'b1;
      ws_beam_r <= entry_r[fetch_layer_r].beam_id;
      ws_layer_r <= fetch_layer_r;
    end
    row_layer_r[0] <= ws_layer_r;
    for (int s = 1; s < WS_RD_LAT; s++) row_layer_r[s] <= row_layer_r[s-1];
    if (row_wait_r[WS_RD_LAT-1]) staged_row_r[row_layer_r[WS_RD_LAT-1]] <= i_ws_row;
  end

  assign o_ws_req     = ws_req_r;
  assign o_ws_carrier = lk_carrier_r;
  assign o_ws_beam    = ws_beam_r;

  // DECISION ONTO THE BEATS
  logic [CAR_W-1:0] tag_carrier;
  logic             tag_capture;

  assign tag_carrier = pipe_r[TAG_STAGE-1].carrier;
  assign tag_capture = ctx_r[tag_carrier].capture &&
      (NPRB_W'(pipe_r[TAG_STAGE-1].prb) < ctx_r[tag_carrier].prb);

  always_ff @(posedge i_clk) begin
    tag_capture_r[0] <= tag_capture;
    tag_parity_r[0]  <= ctx_r[tag_carrier].parity;
    for (int s = 1; s < TAG_DEPTH; s++) begin
      tag_capture_r[s] <= tag_capture_r[s-1];
      tag_parity_r[s]  <= tag_parity_r[s-1];
    end
  end

  // COMBINER INPUT
  beat_t                                       cb_beat;
  cb_tag_t                                     cb_tag;
  logic                                        cb_valid_r;
  logic                                        cb_first_r;
  logic    [RE_PER_BEAT-1:0][        RE_W-1:0] cb_x_r;
  cb_tag_t                                     cb_tag_r;
  logic    [     NLAYER-1:0][WEIGHT_ROW_W-1:0] active_row_r;

  assign cb_beat = pipe_r[DATA_DELAY-1];

  // The PRB number is needed up to the tag stage only
  logic unused_cb_prb;
  assign unused_cb_prb = ^cb_beat.prb;

  always_comb begin
    cb_tag.capture = tag_capture_r[TAG_DEPTH-1];
    cb_tag.sc_last = cb_beat.sc_last;
    cb_tag.carrier = cb_beat.carrier;
    cb_tag.parity  = tag_parity_r[TAG_DEPTH-1];
    cb_tag.width   = half_ctx_r[cb_beat.carrier][tag_parity_r[TAG_DEPTH-1]].width;
  end

  // Only captured beats reach the combiner, because a discarded packet cut by a reset need not
  // hold whole beat pairs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cb_valid_r <= 1'b0;
    else cb_valid_r <= pipe_valid_r[DATA_DELAY-1] && tag_capture_r[TAG_DEPTH-1];
  end

  always_ff @(posedge i_clk) begin
    cb_first_r <= !cb_beat.half;
    cb_x_r     <= cb_beat.data;
    cb_tag_r   <= cb_tag;
    if (pipe_valid_r[DATA_DELAY-1] && cb_beat.prb_start) active_row_r <= staged_row_r;
  end

  // Lane k carries antenna k on the first beat and antenna 4 + k on the second
  always_comb begin
    for (int k = 0; k < RE_PER_BEAT; k++) begin
      for (int l = 0; l < NLAYER; l++) begin
        if (cb_first_r) o_cb_w[k][l] = active_row_r[l][RE_W*k+:RE_W];
        else o_cb_w[k][l] = active_row_r[l][RE_W*(RE_PER_BEAT+k)+:RE_W];
      end
    end
  end

  assign o_cb_valid = cb_valid_r;
  assign o_cb_first = cb_first_r;
  assign o_cb_x     = cb_x_r;
  assign o_cb_user  = cb_tag_r;

  // COMPRESSORS, ONE PER LAYER
  cb_tag_t                         out_tag;
  logic    [ NLAYER-1:0]           comp_in_valid_r;
  logic    [ NLAYER-1:0][RE_W-1:0] comp_in_re_r;
  logic                            comp_in_last_r;
  logic    [WIDTH_W-1:0]           comp_in_width_r;
  logic    [  CAR_W-1:0]           comp_in_carrier_r;
  logic                            comp_in_parity_r;

  assign out_tag = i_cb_user;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) comp_in_valid_r <= '0;
    else begin
      for (int l = 0; l < NLAYER; l++) begin
        comp_in_valid_r[l] <= i_cb_valid && out_tag.capture &&
            (LAYER_CNT_W'(l) < half_ctx_r[out_tag.carrier][out_tag.parity].layers);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    comp_in_re_r      <= i_cb_y;
    comp_in_last_r    <= out_tag.sc_last;
    comp_in_width_r   <= out_tag.width;
    comp_in_carrier_r <= out_tag.carrier;
    comp_in_parity_r  <= out_tag.parity;
  end

  logic [NLAYER-1:0]            comp_valid;
  logic [NLAYER-1:0][MAC_W-1:0] comp_word;
  logic [NLAYER-1:0][      2:0] comp_word_idx;
  logic [NLAYER-1:0]            comp_last;

  for (genvar l = 0; l < NLAYER; l++) begin : g_comp
    gfh_bfp_comp u_comp (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (comp_in_valid_r[l]),
        .i_re      (comp_in_re_r[l]),
        .i_last    (comp_in_last_r),
        .i_width   (comp_in_width_r),
        .o_valid   (comp_valid[l]),
        .o_word    (comp_word[l]),
        .o_word_idx(comp_word_idx[l]),
        .o_last    (comp_last[l])
    );
  end

  // BUFFER WRITE
  // A PRB's words leave the compressors COMP_LAT cycles after its 12th RE and take 6 cycles,
  // well inside the 24 cycles before the next PRB, so one register holds its carrier and half.
  // Address and progress are kept per buffer half. The last PRBs of a symbol are still on their
  // way to the buffer for up to 35 cycles after its last beat, while the next symbol of the
  // carrier may already have started, and that symbol always uses the other half.
  logic     [     CAR_W-1:0]                             wr_carrier_r;
  logic                                                  wr_parity_r;
  logic     [BUF_ADDR_W-1:0]                             wr_addr_r      [NCARRIER][CAP_HALVES];
  logic     [  NCARRIER-1:0][CAP_HALVES-1:0][NPRB_W-1:0] progress_r;
  sym_idx_t [  NCARRIER-1:0][CAP_HALVES-1:0]             progress_sym_r;
  logic                                                  prb_enter;
  logic                                                  prb_done;
  logic                                                  wr_stale;

  // PRBS ON THEIR WAY
  // Captured PRBs of each carrier and half from the tag stage to their last buffer word. Only a
  // forward time step can start a half while PRBs of its previous symbol are still on their way,
  // and the step drops every packet of that symbol. Those PRBs are counted as stale at the start
  // and are not written, so they never land in the new symbol's slots or progress.
  localparam int unsigned FLIGHT_W = 3;

  logic [FLIGHT_W-1:0] flight_r  [NCARRIER][CAP_HALVES];
  logic [FLIGHT_W-1:0] flight_nxt[NCARRIER][CAP_HALVES];
  logic [FLIGHT_W-1:0] stale_r   [NCARRIER][CAP_HALVES];
  logic                half_start[NCARRIER][CAP_HALVES];
  logic                half_done [NCARRIER][CAP_HALVES];

  assign prb_enter = pipe_valid_r[TAG_STAGE-1] && pipe_r[TAG_STAGE-1].prb_start && tag_capture;
  assign prb_done  = comp_valid[0] && comp_last[0];
  assign wr_stale  = stale_r[wr_carrier_r][wr_parity_r] != '0;

  always_comb begin
    for (int c = 0; c < NCARRIER; c++) begin
      for (int h = 0; h < CAP_HALVES; h++) begin
        half_start[c][h] = dec2_valid_r && capture && dec2_carrier_r == CAR_W'(c) &&
            dec2_idx_r[0] == 1'(h);
        half_done[c][h] = prb_done && wr_carrier_r == CAR_W'(c) && wr_parity_r == 1'(h);
        flight_nxt[c][h] = flight_r[c][h] + FLIGHT_W'(prb_enter && tag_carrier == CAR_W'(c) &&
            ctx_r[tag_carrier].parity == 1'(h)) - FLIGHT_W'(half_done[c][h]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NCARRIER; c++) begin
        for (int h = 0; h < CAP_HALVES; h++) begin
          flight_r[c][h] <= '0;
          stale_r[c][h]  <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NCARRIER; c++) begin
        for (int h = 0; h < CAP_HALVES; h++) begin
          flight_r[c][h] <= flight_nxt[c][h];
          if (half_start[c][h]) stale_r[c][h] <= flight_nxt[c][h];
          else if (half_done[c][h] && stale_r[c][h] != '0) stale_r[c][h] <= stale_r[c][h] - 1'b1;
        end
      end
    end
  end

  // ADDRESS AND PROGRESS

  always_ff @(posedge i_clk) begin
    if (comp_in_valid_r[0] && comp_in_last_r) begin
      wr_carrier_r <= comp_in_carrier_r;
      wr_parity_r  <= comp_in_parity_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NCARRIER; c++) begin
        for (int h = 0; h < CAP_HALVES; h++) wr_addr_r[c][h] <= '0;
      end
      progress_r <= '0;
      progress_sym_r <= '0;
    end else begin
      for (int c = 0; c < NCARRIER; c++) begin
        for (int h = 0; h < CAP_HALVES; h++) begin
          if (half_start[c][h]) begin
            wr_addr_r[c][h] <= '0;
            progress_r[c][h] <= '0;
            progress_sym_r[c][h] <= dec2_idx_r;
          end else if (comp_valid[0] && !wr_stale && wr_carrier_r == CAR_W'(c) &&
                       wr_parity_r == 1'(h)) begin
            wr_addr_r[c][h] <= wr_addr_r[c][h] + 1'b1;
            if (comp_last[0]) progress_r[c][h] <= progress_r[c][h] + 1'b1;
          end
        end
      end
    end
  end

  assign o_progress     = progress_r;
  assign o_progress_sym = progress_sym_r;

  gfh_ul_capbuf u_capbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_en     (wr_stale ? '0 : comp_valid),
      .i_wr_carrier(wr_carrier_r),
      .i_wr_parity (wr_parity_r),
      .i_wr_addr   (wr_addr_r[wr_carrier_r][wr_parity_r]),
      .i_wr_data   (comp_word),
      .i_rd_req    (i_buf_req),
      .i_rd_stream (i_buf_stream),
      .i_rd_parity (i_buf_parity),
      .i_rd_prb    (i_buf_prb),
      .i_rd_word   (i_buf_word),
      .o_rd_gnt    (o_buf_gnt),
      .o_rd_data   (o_buf_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ($bits(cb_tag_t) == RADIO_USER_W + 1)
    else $error("gfh_ul_capture: combiner tag does not fill the user bits");
  end

  a_combiner_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cb_valid && !o_cb_first |-> ##COMB_LAT i_cb_valid)
  else $error("gfh_ul_capture: combiner output not COMB_LAT cycles after the second beat");

  for (genvar l = 1; l < NLAYER; l++) begin : g_step_check
    a_layers_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comp_valid[l] |-> comp_valid[0] && (comp_word_idx[l] == comp_word_idx[0]) &&
          (comp_last[l] == comp_last[0]))
    else $error("gfh_ul_capture: compressor of layer %0d out of step", l);
  end

  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_valid[0] && !wr_stale |-> (32'(wr_addr_r[wr_carrier_r][wr_parity_r]) % WORDS_PER_PRB) ==
        32'(comp_word_idx[0]))
  else $error("gfh_ul_capture: buffer word address out of step with the compressor");

  for (genvar c = 0; c < NCARRIER; c++) begin : g_progress_check
    for (genvar h = 0; h < CAP_HALVES; h++) begin : g_half
      a_progress_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        progress_r[c][h] <= NPRB_W'(NPRB_MAX))
      else $error("gfh_ul_capture: progress of carrier %0d half %0d past the band", c, h);
    end
  end

  // No capture start follows a step in the three cycles that the decision pipeline spans
  a_no_start_after_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tb.step |=> !cap_start_r ##1 !cap_start_r ##1 !cap_start_r)
  else $error("gfh_ul_capture: capture start decided across a time step");

  a_lookup_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk_resp |-> !fetch_active_r)
  else $error("gfh_ul_capture: section lookups closer than the weight fetch");

  // A buffer write belongs to a PRB that entered the tag stage after its half's last start
  a_write_own_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_valid[0] && !wr_stale |-> flight_r[wr_carrier_r][wr_parity_r] >
        stale_r[wr_carrier_r][wr_parity_r])
  else $error("gfh_ul_capture: buffer write of a PRB from before its half was started");

  for (genvar c = 0; c < NCARRIER; c++) begin : g_flight_check
    for (genvar h = 0; h < CAP_HALVES; h++) begin : g_half
      a_stale_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r[c][h] <= flight_r[c][h])
      else $error("gfh_ul_capture: more stale PRBs than PRBs on their way");

      a_flight_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_r[c][h] <= FLIGHT_W'(3) && !(half_done[c][h] && flight_r[c][h] == '0))
      else $error("gfh_ul_capture: PRBs on their way out of count");

      // Unless a step came since the half's previous start, the half is started only once that
      // symbol has been written
      logic stepped_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || half_start[c][h]) stepped_r <= 1'b0;
        else if (i_tb.step) stepped_r <= 1'b1;
      end

      a_half_drained :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        half_start[c][h] |-> flight_r[c][h] == '0 || stepped_r)
      else $error("gfh_ul_capture: half started with PRBs of its previous symbol on their way");
    end
  end

  logic control_known;

  assign control_known = !$isunknown({o_cap_start, o_flush, o_ws_boundary, o_lk_req, o_ws_req});

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) control_known)
  else $error("gfh_ul_capture: unknown control output");
`endif

endmodule
