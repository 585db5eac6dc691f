// Play-out read-ahead, fetches each PRB of a symbol and feeds its beats to the beamformer.
module gfh_playout_fetch
  import gfh_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // SYMBOL
    input  logic                     i_sym_go,
    input  slot_idx_t                i_sym_slot,
    input  logic      [   SYM_W-1:0] i_sym_num,
    input  car_cfg_t  [NCARRIER-1:0] i_sym_cfg,
    output logic                     o_sym_done,  // last ring word read, the symbol can be released

    // OUTPUT FIFO CREDIT
    input logic i_pop,

    // SECTION LOOKUP
    output logic                     o_lk_req,
    output logic        [ CAR_W-1:0] o_lk_carrier,
    output slot_idx_t                o_lk_slot,
    output logic        [ SYM_W-1:0] o_lk_sym,
    output logic        [ PRB_W-1:0] o_lk_prb,
    input  sect_entry_t [NLAYER-1:0] i_lk_entry,

    // JITTER BUFFER READ
    output logic                          o_rd_req,
    output logic [ CAR_W-1:0]             o_rd_carrier,
    output logic [ PRB_W-1:0]             o_rd_prb,
    output logic [       1:0]             o_rd_word,
    input  logic [NLAYER-1:0][BEAT_W-1:0] i_rd_data,
    input  logic [NLAYER-1:0]             i_rd_vbit,

    // WEIGHT STORE READ
    output logic                    o_ws_req,
    output logic [       CAR_W-1:0] o_ws_carrier,
    output logic [      BEAM_W-1:0] o_ws_beam,
    input  logic [WEIGHT_ROW_W-1:0] i_ws_row,

    // BEAMFORMER
    output logic                                             o_bf_valid,
    output logic [    NLAYER-1:0][       RE_W-1:0]           o_bf_x,
    output logic [    NLAYER-1:0][RE_PER_BEAT-1:0][RE_W-1:0] o_bf_w,
    output logic [RADIO_USER_W:0]                            o_bf_user,

    // PRB EVENTS, PER STREAM
    output logic [NSTREAM-1:0] o_missing,
    output logic [NSTREAM-1:0] o_unscheduled,
    output logic [NSTREAM-1:0][NPRB_W-1:0] o_seen  // allocated PRBs of the symbol read so far
);

  // PRB PHASES, IN CYCLES AFTER THE LOOKUP REQUEST
  localparam int unsigned ENTRY_PHASE = SECT_LK_LAT;
  localparam int unsigned WS_PHASE = ENTRY_PHASE + 1;
  localparam int unsigned ROW_PHASE = WS_PHASE + WS_RD_LAT;
  localparam int unsigned LOAD_PHASE = (ROW_PHASE + NLAYER > ENTRY_PHASE + 1 + JB_RD_LAT) ?
      ROW_PHASE + NLAYER : ENTRY_PHASE + 1 + JB_RD_LAT;
  localparam int unsigned JB0_PHASE = LOAD_PHASE - JB_RD_LAT;

  // BEATS OF A PRB
  localparam int unsigned BEAT_CNT_W = $clog2(BEATS_PER_PRB);
  localparam int unsigned BEATS_PER_WORD = BEATS_PER_PRB / JB_WORDS_PER_PRB;  // 8
  localparam int unsigned WORD_SHIFT = $clog2(BEATS_PER_WORD);
  localparam int unsigned LAST_BEAT = BEATS_PER_PRB - 1;
  localparam int unsigned LAST_WORD_BEAT = (JB_WORDS_PER_PRB - 1) * BEATS_PER_WORD - 1;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_LIMIT = FIFO_DEPTH - BEATS_PER_PRB;

  // SYMBOL STATE
  logic playing_r;  // PRBs left to issue
  car_cfg_t [NCARRIER-1:0] sym_cfg_r;
  slot_idx_t sym_slot_r;
  logic [SYM_W-1:0] sym_num_r;
  logic [CAR_W-1:0] next_car_r;
  logic [PRB_W-1:0] next_prb_r;
  logic next_last_prb;
  logic next_last_sym;

  // ISSUE
  logic issue;
  logic [BEAT_CNT_W-1:0] gap_r;
  logic [CREDIT_W-1:0] reserved_r;  // beats issued, not yet at the port
  logic [LOAD_PHASE:0] phase_r;  // bit p: a PRB is p cycles past issue

  // ISSUED PRB
  logic [CAR_W-1:0] issue_car_r;
  logic [PRB_W-1:0] issue_prb_r;
  slot_idx_t issue_slot_r;
  logic [SYM_W-1:0] issue_sym_r;
  logic [2:0] issue_layers_r;
  logic issue_last_prb_r;
  logic issue_last_sym_r;
  sect_entry_t [NLAYER-1:0] entry_r;
  logic [NLAYER-1:0][WEIGHT_ROW_W-1:0] next_row_r;
  logic [NLAYER-1:0] layer_on;
  logic [NLAYER-1:0] alloc_on;  // allocated, layer enabled
  logic [NLAYER-1:0] lost;  // allocated, not received
  logic [NLAYER-1:0] stray;  // received, not allocated
  logic [NLAYER-1:0] ws_phase;

  // BEAT STAGE
  logic beat_active_r;
  logic [BEAT_CNT_W-1:0] beat_r;
  logic [CAR_W-1:0] beat_car_r;
  logic [PRB_W-1:0] beat_prb_r;
  logic [SYM_W-1:0] beat_sym_r;
  logic beat_last_prb_r;
  logic beat_last_sym_r;
  logic [NLAYER-1:0] play_r;  // layer carries its sample
  logic [NLAYER-1:0][WEIGHT_ROW_W-1:0] row_r;
  logic [NLAYER-1:0][BEAT_W-1:0] word_r;
  logic word_req;
  logic word_load;
  logic half;
  logic [1:0] re_idx;

  // OUTPUTS
  logic bf_valid_r;
  logic [NLAYER-1:0][RE_W-1:0] bf_x_r;
  logic [NLAYER-1:0][RE_PER_BEAT-1:0][RE_W-1:0] bf_w_r;
  logic [RADIO_USER_W:0] bf_user_r;
  logic sym_done_r;
  logic [NSTREAM-1:0] missing_r;
  logic [NSTREAM-1:0] unscheduled_r;
  logic [NSTREAM-1:0][NPRB_W-1:0] seen_r;

  // SYMBOL PROGRESS
  assign next_last_prb = next_prb_r == PRB_W'(sym_cfg_r[next_car_r].prb - 1'b1);
  assign next_last_sym = next_last_prb && ((next_car_r == CAR_W'(NCARRIER - 1)) ||
                                           (sym_cfg_r[NCARRIER-1].prb == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      playing_r  <= 1'b0;
      next_car_r <= '0;
      next_prb_r <= '0;
    end else if (i_sym_go) begin
      playing_r  <= 1'b1;
      next_car_r <= (i_sym_cfg[0].prb != '0) ? CAR_W'(0) : CAR_W'(1);
      next_prb_r <= '0;
    end else if (issue) begin
      if (next_last_sym) playing_r <= 1'b0;
      else if (next_last_prb) begin
        next_car_r <= next_car_r + 1'b1;
        next_prb_r <= '0;
      end else next_prb_r <= next_prb_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_go) begin
      sym_cfg_r  <= i_sym_cfg;
      sym_slot_r <= i_sym_slot;
      sym_num_r  <= i_sym_num;
    end
  end

  // ISSUE
  // A PRB is issued only when the FIFO has room for all its beats, counting beats still in
  // flight, so nothing behind the issue point ever waits. PRBs are at least 24 cycles apart,
  // which keeps every read port and register below free of overlap between neighbours.
  assign issue = playing_r && (gap_r == '0) && (reserved_r <= CREDIT_W'(CREDIT_LIMIT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r      <= '0;
      reserved_r <= '0;
      phase_r    <= '0;
    end else begin
      if (issue) gap_r <= BEAT_CNT_W'(BEATS_PER_PRB - 1);
      else if (gap_r != '0) gap_r <= gap_r - 1'b1;
      reserved_r <= reserved_r + (issue ? CREDIT_W'(BEATS_PER_PRB) : '0) - CREDIT_W'(i_pop);
      phase_r <= {phase_r[LOAD_PHASE-1:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_car_r  <= '0;
      issue_prb_r  <= '0;
      issue_slot_r <= '0;
      issue_sym_r  <= '0;
    end else if (issue) begin
      issue_car_r  <= next_car_r;
      issue_prb_r  <= next_prb_r;
      issue_slot_r <= sym_slot_r;
      issue_sym_r  <= sym_num_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_layers_r   <= sym_cfg_r[next_car_r].layers;
      issue_last_prb_r <= next_last_prb;
      issue_last_sym_r <= next_last_sym;
    end
  end

  // SECTION LOOKUP
  assign o_lk_req = phase_r[0];
  assign o_lk_carrier = issue_car_r;
  assign o_lk_slot = issue_slot_r;
  assign o_lk_sym = issue_sym_r;
  assign o_lk_prb = issue_prb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) entry_r <= '0;
    else if (phase_r[ENTRY_PHASE]) entry_r <= i_lk_entry;
  end

  // WEIGHT ROWS
  assign ws_phase = phase_r[WS_PHASE+:NLAYER];
  assign o_ws_req = |ws_phase;
  assign o_ws_carrier = issue_car_r;

  always_comb begin
    o_ws_beam = '0;
    for (int l = 0; l < NLAYER; l++) begin
      if (ws_phase[l]) o_ws_beam = entry_r[l].beam_id;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NLAYER; l++) begin
      if (phase_r[ROW_PHASE+l]) next_row_r[l] <= i_ws_row;
    end
  end

  // RING WORDS
  // Word 0 comes with the PRB fetch, words 1 and 2 are read by the beat stage one word ahead.
  assign word_req = beat_active_r &&
      ((beat_r == BEAT_CNT_W'(BEATS_PER_WORD - 1 - JB_RD_LAT)) ||
       (beat_r == BEAT_CNT_W'(2 * BEATS_PER_WORD - 1 - JB_RD_LAT)));
  assign word_load = phase_r[LOAD_PHASE] || (beat_active_r &&
      ((beat_r == BEAT_CNT_W'(BEATS_PER_WORD - 1)) || (beat_r == BEAT_CNT_W'(LAST_WORD_BEAT))));

  assign o_rd_req = phase_r[JB0_PHASE] || word_req;
  assign o_rd_carrier = phase_r[JB0_PHASE] ? issue_car_r : beat_car_r;
  assign o_rd_prb = phase_r[JB0_PHASE] ? issue_prb_r : beat_prb_r;
  assign o_rd_word = phase_r[JB0_PHASE] ? 2'd0 :
      2'((beat_r + BEAT_CNT_W'(1 + JB_RD_LAT)) >> WORD_SHIFT);

  // PRB LOAD
  // The valid bits of word 0 decide the whole PRB, so it is counted once and never played
  // in part.
  always_comb begin
    for (int l = 0; l < NLAYER; l++) layer_on[l] = l < int'(issue_layers_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_car_r <= '0;
      beat_prb_r <= '0;
    end else if (phase_r[LOAD_PHASE]) begin
      beat_car_r <= issue_car_r;
      beat_prb_r <= issue_prb_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r[LOAD_PHASE]) begin
      row_r           <= next_row_r;
      beat_sym_r      <= issue_sym_r;
      beat_last_prb_r <= issue_last_prb_r;
      beat_last_sym_r <= issue_last_sym_r;
      for (int l = 0; l < NLAYER; l++) begin
        play_r[l] <= layer_on[l] && entry_r[l].alloc && i_rd_vbit[l];
      end
    end
    if (word_load) word_r <= i_rd_data;
  end

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      alloc_on[l] = layer_on[l] && entry_r[l].alloc;
      lost[l]     = alloc_on[l] && !i_rd_vbit[l];
      stray[l]    = layer_on[l] && !entry_r[l].alloc && i_rd_vbit[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missing_r     <= '0;
      unscheduled_r <= '0;
    end else begin
      missing_r     <= phase_r[LOAD_PHASE] ? NSTREAM'(lost) << (issue_car_r * NLAYER) : '0;
      unscheduled_r <= phase_r[LOAD_PHASE] ? NSTREAM'(stray) << (issue_car_r * NLAYER) : '0;
    end
  end

  // ALLOCATED PRBS READ
  // Played or counted missing, per stream. The timeline takes them from the table's count of the
  // symbol once it has been read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_r <= '0;
    else if (i_sym_go) seen_r <= '0;
    else if (phase_r[LOAD_PHASE]) begin
      for (int l = 0; l < NLAYER; l++) begin
        if (alloc_on[l]) begin
          seen_r[{issue_car_r, LAYER_W'(l)}] <= seen_r[{issue_car_r, LAYER_W'(l)}] + 1'b1;
        end
      end
    end
  end

  // BEAT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_active_r <= 1'b0;
      beat_r        <= '0;
      sym_done_r    <= 1'b0;
    end else begin
      if (phase_r[LOAD_PHASE]) begin
        beat_active_r <= 1'b1;
        beat_r        <= '0;
      end else if (beat_active_r) begin
        if (beat_r == BEAT_CNT_W'(LAST_BEAT)) beat_active_r <= 1'b0;
        beat_r <= beat_r + 1'b1;
      end
      sym_done_r <= beat_active_r && beat_last_sym_r && (beat_r == BEAT_CNT_W'(LAST_WORD_BEAT));
    end
  end

  // Beat b is subcarrier b / 2, antennas 0-3 on even beats and 4-7 on odd ones
  assign half   = beat_r[0];
  assign re_idx = beat_r[2:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bf_valid_r <= 1'b0;
    else bf_valid_r <= beat_active_r;
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NLAYER; l++) begin
      bf_x_r[l] <= play_r[l] ? word_r[l][re_idx*RE_W+:RE_W] : '0;
      for (int k = 0; k < RE_PER_BEAT; k++) begin
        bf_w_r[l][k] <= row_r[l][({half, 2'(k)})*RE_W+:RE_W];
      end
    end
    bf_user_r <= {
      beat_last_prb_r && (beat_r == BEAT_CNT_W'(LAST_BEAT)), beat_sym_r, half, 2'b00, beat_car_r
    };
  end

  assign o_bf_valid = bf_valid_r;
  assign o_bf_x = bf_x_r;
  assign o_bf_w = bf_w_r;
  assign o_bf_user = bf_user_r;
  assign o_sym_done = sym_done_r;
  assign o_missing = missing_r;
  assign o_unscheduled = unscheduled_r;
  assign o_seen = seen_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (JB0_PHASE + BEATS_PER_PRB <= LOAD_PHASE + 1 + 2 * BEATS_PER_WORD - 1 - JB_RD_LAT)
  begin : g_phase_check
    $error("gfh_playout_fetch: ring reads of neighbouring PRBs overlap");
  end

  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_go |-> !playing_r)
  else $error("gfh_playout_fetch: symbol started while the last one issues PRBs");

  a_go_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym_go |-> (i_sym_cfg[0].prb != '0) || (i_sym_cfg[1].prb != '0))
  else $error("gfh_playout_fetch: symbol started with no carrier");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= CREDIT_W'(FIFO_DEPTH))
  else $error("gfh_playout_fetch: credit past the FIFO depth");

  a_pop_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> reserved_r != '0)
  else $error("gfh_playout_fetch: beat left the port without a credit");

  // Every allocated PRB of an enabled layer is played from the ring or counted missing, not both.
  logic [NLAYER-1:0] missing_layers;
  assign missing_layers = missing_r[NLAYER-1:0] | missing_r[NSTREAM-1:NLAYER];

  a_prb_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r[LOAD_PHASE] |=> ((play_r | missing_layers) == $past(
      alloc_on
  )) && ((play_r & missing_layers) == '0))
  else $error("gfh_playout_fetch: allocated PRB neither played nor counted missing");

  // Each PRB adds at most one per stream
  for (genvar l = 0; l < NLAYER; l++) begin : g_seen_check
    a_seen_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r[LOAD_PHASE] |-> (int'(seen_r[{issue_car_r, LAYER_W'(l)}]) <= int'(issue_prb_r)))
    else $error("gfh_playout_fetch: layer %0d read more allocated PRBs than PRBs issued", l);
  end

  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r[LOAD_PHASE] |-> !beat_active_r || (beat_r == BEAT_CNT_W'(LAST_BEAT)))
  else $error("gfh_playout_fetch: PRB loaded over a PRB still in its beats");
`endif

endmodule
