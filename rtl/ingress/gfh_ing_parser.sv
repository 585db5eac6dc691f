// Frame walker: collects header words for the checks, then streams or skips the rest of a frame.
module gfh_ing_parser
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WORD QUEUE HEAD
    input  logic      i_word_valid,
    input  ing_word_t i_word,
    output logic      o_word_pop,

    // HEADER TO THE CHECKS
    output logic                                      o_hdr_valid,
    output logic  [            2:0][STORE_WORD_W-1:0] o_hdr_words,
    output logic  [FRAME_LEN_W-1:0]                   o_hdr_length,
    output time_t                                     o_hdr_arrival,
    output logic                                      o_hdr_wait,

    // DECISION
    input logic      i_dec_valid,
    input logic      i_dec_accept,
    input ing_uctx_t i_dec_ctx,

    // DL U-PLANE PAYLOAD
    output logic                    o_up_valid,
    output logic     [   MAC_W-1:0] o_up_data,
    output logic     [         3:0] o_up_bytes,
    output logic                    o_up_first,
    output logic                    o_up_last,
    output logic     [STREAM_W-1:0] o_up_stream,
    output sym_idx_t                o_up_sym_idx,
    output logic     [   PRB_W-1:0] o_up_start_prb,
    output logic     [  NPRB_W-1:0] o_up_num_prb,
    output logic     [ WIDTH_W-1:0] o_up_width,
    output time_t                   o_up_arrival,
    input  logic                    i_up_ready
);

  typedef enum logic [1:0] {
    M_HDR,
    M_WAIT,
    M_STREAM,
    M_DISCARD
  } mode_e;

  // Payload of an untagged frame starts at byte 30 (word 1, lane 14), of a tagged one at
  // byte 34 (word 2, lane 2). Later beats are half words, so four shifts cover every case.
  localparam logic [3:0] START_LANE_UNTAGGED = 4'd14;
  localparam logic [3:0] START_LANE_TAGGED = 4'd2;
  localparam int unsigned TYPE_LANE_UNTAGGED = ETH_HDR_BYTES;  // word 0
  localparam int unsigned TYPE_LANE_TAGGED = ETH_HDR_BYTES + VLAN_TAG_BYTES - 16;  // word 1

  mode_e        mode_r;
  logic  [ 1:0] hdr_idx_r;
  logic         hdr_tagged_r;

  // HEADER CAPTURE
  logic         take_hdr;
  logic         has_vlan;
  logic         complete;
  logic         dl_u_type;
  logic  [15:0] tpid;

  assign take_hdr = (mode_r == M_HDR) && i_word_valid;
  assign tpid = (hdr_idx_r == 2'd0) ? {i_word.data[8*12+:8], i_word.data[8*13+:8]} :
      {o_hdr_words[0][8*12+:8], o_hdr_words[0][8*13+:8]};
  assign has_vlan = tpid == TPID_8021Q;
  assign complete = i_word.last || (hdr_idx_r == 2'd2) || ((hdr_idx_r == 2'd1) && !has_vlan);
  assign dl_u_type = has_vlan ? (o_hdr_words[1][8*TYPE_LANE_TAGGED+:4] == MSG_DL_U) :
      (o_hdr_words[0][8*TYPE_LANE_UNTAGGED+:4] == MSG_DL_U);

  always_ff @(posedge i_clk) begin
    if (take_hdr) begin
      o_hdr_words[hdr_idx_r] <= i_word.data;
      if (hdr_idx_r == 2'd0) begin
        o_hdr_length  <= i_word.length;
        o_hdr_arrival <= i_word.arrival;
      end
      if (complete) begin
        hdr_tagged_r <= has_vlan;
        o_hdr_wait   <= !i_word.last && dl_u_type;
      end
    end
  end

  // STREAMER STATE
  logic                    str_active_r;
  logic                    cur_valid_r;
  logic [STORE_WORD_W-1:0] cur_r;
  logic [             3:0] pos_r;
  logic [ FRAME_LEN_W-1:0] remaining_r;
  logic                    first_r;
  logic                    dec_seen_r;
  logic                    dec_accept_r;

  logic                    advance;
  logic                    emit;
  logic [             4:0] avail;
  logic [             3:0] count;
  logic                    exhausted;
  logic                    finish;
  logic                    refill;
  logic                    got_dec;
  logic                    accept;
  logic                    start;
  logic                    discard;

  assign advance = !o_up_valid || i_up_ready;
  assign emit = str_active_r && cur_valid_r && advance;
  assign avail = pos_r[3] ? 5'd16 - 5'(pos_r) : 5'd8 - 5'(pos_r);
  assign finish = remaining_r <= FRAME_LEN_W'(avail);
  assign count = finish ? remaining_r[3:0] : avail[3:0];
  assign exhausted = pos_r[3] && (5'(count) == avail);
  assign refill = (mode_r == M_STREAM) && i_word_valid && str_active_r &&
      (!cur_valid_r || (emit && exhausted && !finish));

  assign got_dec = dec_seen_r || i_dec_valid;
  assign accept = dec_seen_r ? dec_accept_r : i_dec_accept;
  assign start = (mode_r == M_WAIT) && got_dec && accept && !str_active_r && advance;
  assign discard = (mode_r == M_DISCARD) && i_word_valid;

  assign o_word_pop = take_hdr || refill || discard;

  // MODE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r      <= M_HDR;
      hdr_idx_r   <= '0;
      o_hdr_valid <= 1'b0;
      dec_seen_r  <= 1'b0;
    end else begin
      o_hdr_valid <= take_hdr && complete;
      unique case (mode_r)
        M_HDR: begin
          if (take_hdr) begin
            hdr_idx_r <= complete ? 2'd0 : hdr_idx_r + 1'b1;
            if (complete && !i_word.last) mode_r <= dl_u_type ? M_WAIT : M_DISCARD;
          end
        end
        M_WAIT: begin
          if (start) begin
            mode_r     <= M_STREAM;
            dec_seen_r <= 1'b0;
          end else if (got_dec && !accept) begin
            mode_r     <= M_DISCARD;
            dec_seen_r <= 1'b0;
          end else if (i_dec_valid) begin
            dec_seen_r <= 1'b1;
          end
        end
        M_STREAM: begin
          // The streamer may still be emitting from the last word while the next header is read.
          if (refill && i_word.last) mode_r <= M_HDR;
          else if (emit && finish) mode_r <= M_DISCARD;
        end
        M_DISCARD: begin
          if (discard && i_word.last) mode_r <= M_HDR;
        end
        default: mode_r <= M_HDR;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid && !dec_seen_r) dec_accept_r <= i_dec_accept;
  end

  // STREAMER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      str_active_r <= 1'b0;
      cur_valid_r  <= 1'b0;
      o_up_valid   <= 1'b0;
    end else begin
      if (start) begin
        str_active_r <= 1'b1;
        cur_valid_r  <= 1'b1;
      end else if (emit && finish) begin
        str_active_r <= 1'b0;
        cur_valid_r  <= 1'b0;
      end else if (refill) begin
        cur_valid_r <= 1'b1;
      end else if (emit && exhausted) begin
        cur_valid_r <= 1'b0;
      end

      if (emit) o_up_valid <= 1'b1;
      else if (i_up_ready) o_up_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      cur_r       <= hdr_tagged_r ? o_hdr_words[2] : o_hdr_words[1];
      pos_r       <= hdr_tagged_r ? START_LANE_TAGGED : START_LANE_UNTAGGED;
      remaining_r <= i_dec_ctx.payload;
      first_r     <= 1'b1;
    end else begin
      if (refill) begin
        cur_r <= i_word.data;
        pos_r <= '0;
      end else if (emit) begin
        pos_r <= pos_r + count;
      end
      if (emit) begin
        remaining_r <= remaining_r - FRAME_LEN_W'(count);
        first_r     <= 1'b0;
      end
    end
  end

  // OUTPUT BEAT AND FRAME CONTEXT
  logic [MAC_W-1:0] beat_data;

  always_comb begin
    unique case (pos_r)
      4'd0: beat_data = cur_r[MAC_W-1:0];
      START_LANE_TAGGED: beat_data = MAC_W'(cur_r[8*START_LANE_TAGGED+:MAC_W]);
      4'd8: beat_data = cur_r[STORE_WORD_W-1:MAC_W];
      default: beat_data = MAC_W'(cur_r[STORE_WORD_W-1:8*START_LANE_UNTAGGED]);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_up_data  <= beat_data;
      o_up_bytes <= count;
      o_up_first <= first_r;
      o_up_last  <= finish;
    end
    if (start) begin
      o_up_stream    <= i_dec_ctx.stream;
      o_up_sym_idx   <= i_dec_ctx.sym_idx;
      o_up_start_prb <= i_dec_ctx.start_prb;
      o_up_num_prb   <= i_dec_ctx.num_prb;
      o_up_width     <= i_dec_ctx.width;
      o_up_arrival   <= i_dec_ctx.arrival;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_up_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_up_valid && !i_up_ready |=> o_up_valid && $stable(
      o_up_data
  ) && $stable(
      o_up_bytes
  ) && $stable(
      o_up_first
  ) && $stable(
      o_up_last
  ));

  a_up_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_up_valid |-> (o_up_bytes != '0) && (o_up_bytes <= 4'd8));

  a_pos_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    str_active_r |-> pos_r inside {4'd0, START_LANE_TAGGED, 4'd8, START_LANE_UNTAGGED});

  a_dec_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> mode_r == M_WAIT)
  else $error("gfh_ing_parser: decision for a frame nobody waits for");

  a_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_hdr |-> i_word.first == (hdr_idx_r == 2'd0));

  a_stream_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_dec_ctx.payload != '0);
`endif

endmodule
