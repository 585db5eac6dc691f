// Builds UL frames from grants, with the header, the capture-buffer payload and a byte realigner.
module gfh_egr_builder
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ETHERNET SETTINGS
    input logic [47:0] i_dst_mac,
    input logic [47:0] i_src_mac,
    input logic [15:0] i_ethertype,
    input logic [15:0] i_vlan_tci,

    // GRANTS
    input  logic      i_grant_valid,
    input  ul_grant_t i_grant,
    output logic      o_grant_ready,

    // STORE RESERVATION
    output logic                    o_alloc_valid,
    output logic  [STORE_CNT_W-1:0] o_alloc_words,
    output logic  [FRAME_LEN_W-1:0] o_alloc_length,
    output time_t                   o_alloc_deadline,
    output logic  [   STREAM_W-1:0] o_alloc_stream,
    output logic                    o_alloc_vlan,
    input  logic                    i_alloc_ready,

    // CAPTURE BUFFER
    output logic                o_buf_req,
    output logic [STREAM_W-1:0] o_buf_stream,
    output logic                o_buf_parity,
    output logic [   PRB_W-1:0] o_buf_prb,
    output logic [         2:0] o_buf_word,
    input  logic                i_buf_gnt,
    input  logic [   MAC_W-1:0] i_buf_data,

    // STORE WRITE
    output logic               o_wr_valid,
    output logic [STORE_W-1:0] o_wr_data,
    output logic               o_wr_end     // frame finished, its last word goes with it if any
);

  localparam int unsigned DESC_IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_PTR_W = DESC_IDX_W + 1;
  localparam int unsigned COUNT_W = 4;  // bytes of a token, 0 to 8
  localparam int unsigned FILL_W = $clog2(STORE_WORD_BYTES);
  localparam int unsigned HDR_BUF_BYTES = HDR_TOKENS_MAX * TOKEN_BYTES;
  localparam int unsigned TOKEN_SHIFT = $clog2(TOKEN_BYTES);
  localparam int unsigned ADDR_BYTES = 6;  // MAC address
  localparam int unsigned TYPE_AT = 2 * ADDR_BYTES;  // Ethertype, or the tag when present
  localparam int unsigned PLAIN_LAST = (HDR_PLAIN - 1) / TOKEN_BYTES;
  localparam int unsigned TAGGED_LAST = (HDR_TAGGED - 1) / TOKEN_BYTES;

  // Granted frame as the sequencer needs it
  typedef struct packed {
    logic [STREAM_W-1:0]  stream;
    logic                 parity;      // capture buffer half
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0]     start_prb;
    logic [NPRB_W-1:0]    num_prb;
    logic [WIDTH_W-1:0]   width;
    logic                 vlan;
  } desc_t;

  // Position of the symbol in the frame-ID period
  typedef struct packed {
    logic [FRAME_W-1:0]    frame;
    logic [SUBFRAME_W-1:0] subframe;
    logic                  slot;
    logic [SYM_W-1:0]      sym;
  } position_t;

  // Bytes for the realigner, in frame order
  typedef struct packed {
    logic               from_buf;  // data comes from the capture buffer
    logic               last;      // flush the partial word, end of frame
    logic [COUNT_W-1:0] count;
    logic [MAC_W-1:0]   data;
  } token_t;

  typedef enum logic [1:0] {
    PH_HEADER,
    PH_PAYLOAD,
    PH_END
  } phase_e;

  // GRANT REGISTER
  logic                        run_r;
  logic                        grant_valid_r;
  ul_grant_t                   grant_r;
  logic      [STORE_CNT_W-1:0] grant_words_r;
  logic                        grant_take;
  logic                        desc_room;
  logic                        move;

  assign o_grant_ready = run_r && !grant_valid_r;
  assign grant_take    = i_grant_valid && o_grant_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r         <= 1'b0;
      grant_valid_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      if (grant_take) grant_valid_r <= 1'b1;
      else if (move) grant_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_take) begin
      grant_r <= i_grant;
      grant_words_r <= STORE_CNT_W'(((FRAME_LEN_W + 1)'(i_grant.length) +
          (FRAME_LEN_W + 1)'(STORE_WORD_BYTES - 1)) >> FILL_W);
    end
  end

  // STORE RESERVATION
  // The frame takes its store words and its queue slot when it enters the descriptor queue.
  assign o_alloc_valid    = grant_valid_r && desc_room;
  assign o_alloc_words    = grant_words_r;
  assign o_alloc_length   = grant_r.length;
  assign o_alloc_deadline = grant_r.deadline;
  assign o_alloc_stream   = grant_r.stream;
  assign o_alloc_vlan     = grant_r.vlan;
  assign move             = o_alloc_valid && i_alloc_ready;

  // DESCRIPTOR QUEUE
  desc_t                      desc_r       [DESC_DEPTH];
  position_t                  position_r   [DESC_DEPTH];
  logic      [DESC_DEPTH-1:0] split_done_r;
  logic      [DESC_PTR_W-1:0] desc_wr_r;
  logic      [DESC_PTR_W-1:0] desc_rd_r;
  logic                       desc_pop;
  desc_t                      head;
  position_t                  head_pos;
  logic                       head_ready;

  logic                       split_valid;
  logic      [DESC_IDX_W-1:0] split_tag;
  position_t                  split_pos;

  assign desc_room  = (desc_wr_r - desc_rd_r) != DESC_PTR_W'(DESC_DEPTH);
  assign head       = desc_r[desc_rd_r[DESC_IDX_W-1:0]];
  assign head_pos   = position_r[desc_rd_r[DESC_IDX_W-1:0]];
  assign head_ready = (desc_wr_r != desc_rd_r) && split_done_r[desc_rd_r[DESC_IDX_W-1:0]];

  gfh_egr_sym_split #(
      .TAG_W(DESC_IDX_W)
  ) u_sym_split (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (move),
      .i_tag     (desc_wr_r[DESC_IDX_W-1:0]),
      .i_sym_idx (grant_r.sym_idx),
      .o_valid   (split_valid),
      .o_tag     (split_tag),
      .o_frame   (split_pos.frame),
      .o_subframe(split_pos.subframe),
      .o_slot    (split_pos.slot),
      .o_sym     (split_pos.sym)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_r    <= '0;
      desc_rd_r    <= '0;
      split_done_r <= '0;
    end else begin
      if (move) begin
        desc_wr_r <= desc_wr_r + 1'b1;
        split_done_r[desc_wr_r[DESC_IDX_W-1:0]] <= 1'b0;
      end
      if (split_valid) split_done_r[split_tag] <= 1'b1;
      if (desc_pop) desc_rd_r <= desc_rd_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      desc_r[desc_wr_r[DESC_IDX_W-1:0]] <= '{
          stream: grant_r.stream,
          parity: grant_r.sym_idx[0],
          section_id: grant_r.section_id,
          start_prb: grant_r.start_prb,
          num_prb: grant_r.num_prb,
          width: grant_r.width,
          vlan: grant_r.vlan
      };
    end
    if (split_valid) position_r[split_tag] <= split_pos;
  end

  // HEADER BYTES
  // Destination and the top of the source address go out in the first token straight from the
  // configuration, and the rest of the Ethernet fields are copied in that same cycle, so a
  // configuration change never mixes old and new fields inside one frame.
  logic     [              31:0]            src_low_r;
  logic     [              15:0]            ethertype_r;
  logic     [              15:0]            tci_r;
  msg_hdr_t                                 msg;
  logic     [ MSG_HDR_BYTES-1:0][      7:0] msg_bytes;
  logic     [ HDR_BUF_BYTES-1:0][      7:0] hdr_bytes;
  logic     [HDR_TOKENS_MAX-1:0][MAC_W-1:0] hdr_tokens;

  always_comb begin
    msg            = '0;
    msg.version    = MSG_VERSION;
    msg.msg_type   = MSG_UL_U;
    msg.carrier    = head.stream[STREAM_W-1];
    msg.layer      = HDR_LAYER_W'(head.stream[LAYER_W-1:0]);
    msg.frame      = head_pos.frame;
    msg.subframe   = head_pos.subframe;
    msg.slot       = 4'(head_pos.slot);
    msg.start_sym  = head_pos.sym;
    msg.num_sym    = 4'd1;
    msg.section_id = head.section_id;
    msg.start_prb  = 16'(head.start_prb);
    msg.num_prb    = 16'(head.num_prb);
    msg.width      = 8'(head.width);
    for (int i = 0; i < MSG_HDR_BYTES; i++) msg_bytes[i] = msg[8*(MSG_HDR_BYTES-1-i)+:8];
  end

  logic [8*ADDR_BYTES-1:0] source;
  logic [8*VLAN_TAG_BYTES-1:0] tag;

  always_comb begin
    source    = {i_src_mac[47:32], src_low_r};
    tag       = {TPID_8021Q, tci_r};
    hdr_bytes = '0;
    for (int i = 0; i < ADDR_BYTES; i++) begin
      hdr_bytes[i]            = i_dst_mac[8*(ADDR_BYTES-1-i)+:8];
      hdr_bytes[ADDR_BYTES+i] = source[8*(ADDR_BYTES-1-i)+:8];
    end
    if (head.vlan) begin
      for (int i = 0; i < VLAN_TAG_BYTES; i++)
      hdr_bytes[TYPE_AT+i] = tag[8*(VLAN_TAG_BYTES-1-i)+:8];
      hdr_bytes[TYPE_AT+VLAN_TAG_BYTES]   = ethertype_r[15:8];
      hdr_bytes[TYPE_AT+VLAN_TAG_BYTES+1] = ethertype_r[7:0];
      for (int i = 0; i < MSG_HDR_BYTES; i++)
      hdr_bytes[ETH_HDR_BYTES+VLAN_TAG_BYTES+i] = msg_bytes[i];
    end else begin
      hdr_bytes[TYPE_AT]   = ethertype_r[15:8];
      hdr_bytes[TYPE_AT+1] = ethertype_r[7:0];
      for (int i = 0; i < MSG_HDR_BYTES; i++) hdr_bytes[ETH_HDR_BYTES+i] = msg_bytes[i];
    end
    hdr_tokens = hdr_bytes;
  end

  // SEQUENCER
  phase_e               phase_r;
  logic   [        2:0] hdr_idx_r;
  logic   [  PRB_W-1:0] prb_r;
  logic   [ NPRB_W-1:0] prb_left_r;
  logic   [        2:0] word_r;

  logic   [        5:0] prb_size;
  logic   [        2:0] last_word;
  logic   [COUNT_W-1:0] last_word_bytes;
  logic   [        2:0] hdr_last_idx;
  logic   [COUNT_W-1:0] hdr_last_bytes;
  logic                 issue;
  token_t               token;

  assign prb_size = prb_bytes(head.width);
  assign last_word = 3'((prb_size - 6'd1) >> TOKEN_SHIFT);
  assign last_word_bytes = COUNT_W'((prb_size - 6'd1) & 6'(TOKEN_BYTES - 1)) + 1'b1;
  assign hdr_last_idx = head.vlan ? 3'(TAGGED_LAST) : 3'(PLAIN_LAST);
  assign hdr_last_bytes  = head.vlan ? COUNT_W'(HDR_TAGGED - TOKEN_BYTES * TAGGED_LAST) :
      COUNT_W'(HDR_PLAIN - TOKEN_BYTES * PLAIN_LAST);

  assign o_buf_req = head_ready && (phase_r == PH_PAYLOAD);
  assign o_buf_stream = head.stream;
  assign o_buf_parity = head.parity;
  assign o_buf_prb = prb_r;
  assign o_buf_word = word_r;

  assign issue = head_ready && ((phase_r != PH_PAYLOAD) || i_buf_gnt);
  assign desc_pop = issue && (phase_r == PH_END);

  always_comb begin
    token = '0;
    unique case (phase_r)
      PH_HEADER: begin
        token.data  = hdr_tokens[hdr_idx_r];
        token.count = (hdr_idx_r == hdr_last_idx) ? hdr_last_bytes : COUNT_W'(TOKEN_BYTES);
      end
      PH_PAYLOAD: begin
        token.from_buf = 1'b1;
        token.count    = (word_r == last_word) ? last_word_bytes : COUNT_W'(TOKEN_BYTES);
      end
      default: token.last = 1'b1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r    <= PH_HEADER;
      hdr_idx_r  <= '0;
      prb_r      <= '0;
      prb_left_r <= '0;
      word_r     <= '0;
    end else if (issue) begin
      unique case (phase_r)
        PH_HEADER: begin
          if (hdr_idx_r == hdr_last_idx) begin
            phase_r    <= PH_PAYLOAD;
            hdr_idx_r  <= '0;
            prb_r      <= head.start_prb;
            prb_left_r <= head.num_prb;
            word_r     <= '0;
          end else begin
            hdr_idx_r <= hdr_idx_r + 1'b1;
          end
        end
        PH_PAYLOAD: begin
          if (word_r == last_word) begin
            word_r     <= '0;
            prb_r      <= prb_r + 1'b1;
            prb_left_r <= prb_left_r - 1'b1;
            if (prb_left_r == NPRB_W'(1)) phase_r <= PH_END;
          end else begin
            word_r <= word_r + 1'b1;
          end
        end
        default: phase_r <= PH_HEADER;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && (phase_r == PH_HEADER) && (hdr_idx_r == '0)) begin
      src_low_r   <= i_src_mac[31:0];
      ethertype_r <= i_ethertype;
      tci_r       <= i_vlan_tci;
    end
  end

  // READ LATENCY ALIGNMENT
  // Every token waits as long as a buffer read so that tokens reach the realigner in order.
  logic   [CAPBUF_RD_LAT-1:0] tok_valid_r;
  token_t                     tok_r       [CAPBUF_RD_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tok_valid_r <= '0;
    else tok_valid_r <= CAPBUF_RD_LAT'({tok_valid_r, issue});
  end

  always_ff @(posedge i_clk) begin
    tok_r[0] <= token;
    for (int i = 1; i < CAPBUF_RD_LAT; i++) tok_r[i] <= tok_r[i-1];
  end

  // REALIGNER
  // Bytes at and above the fill level are masked rather than cleared, so the accumulator needs no
  // reset and the unused tail of a frame's last word reads as zero, which is its padding.
  token_t                             tok;
  logic                               tok_valid;
  logic   [          FILL_W-1:0]      fill_r;
  logic   [         STORE_W-1:0]      acc_r;
  logic   [           MAC_W-1:0]      in_data;
  logic   [STORE_WORD_BYTES-1:0][7:0] acc_kept;
  logic   [   STORE_W+MAC_W-1:0]      merged;
  logic   [            FILL_W:0]      total;
  logic                               word_full;
  logic                               wr_valid_r;
  logic   [         STORE_W-1:0]      wr_data_r;
  logic                               wr_end_r;

  assign tok       = tok_r[CAPBUF_RD_LAT-1];
  assign tok_valid = tok_valid_r[CAPBUF_RD_LAT-1];
  assign in_data   = tok.from_buf ? i_buf_data : tok.data;
  assign total     = (FILL_W + 1)'(fill_r) + (FILL_W + 1)'(tok.count);
  assign word_full = total >= (FILL_W + 1)'(STORE_WORD_BYTES);

  always_comb begin
    for (int b = 0; b < STORE_WORD_BYTES; b++) begin
      acc_kept[b] = (b < int'(fill_r)) ? acc_r[8*b+:8] : 8'h00;
    end
    merged = (STORE_W + MAC_W)'(acc_kept) | ((STORE_W + MAC_W)'(in_data) << {fill_r, 3'b000});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r     <= '0;
      wr_valid_r <= 1'b0;
      wr_end_r   <= 1'b0;
    end else begin
      wr_valid_r <= 1'b0;
      wr_end_r   <= 1'b0;
      if (tok_valid) begin
        if (tok.last) begin
          wr_valid_r <= fill_r != '0;
          wr_end_r   <= 1'b1;
          fill_r     <= '0;
        end else if (word_full) begin
          wr_valid_r <= 1'b1;
          fill_r     <= FILL_W'(total - (FILL_W + 1)'(STORE_WORD_BYTES));
        end else begin
          fill_r <= FILL_W'(total);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_valid) begin
      if (tok.last) begin
        wr_data_r <= acc_kept;
      end else if (word_full) begin
        wr_data_r <= merged[STORE_W-1:0];
        acc_r     <= STORE_W'(merged[STORE_W+:MAC_W]);
      end else begin
        acc_r <= merged[STORE_W-1:0];
      end
    end
  end

  assign o_wr_valid = wr_valid_r;
  assign o_wr_data  = wr_data_r;
  assign o_wr_end   = wr_end_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid && !o_grant_ready |=> i_grant_valid && $stable(
      i_grant
  ))
  else $error("gfh_egr_builder: grant changed while waiting");

  a_grant_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_take |-> (i_grant.num_prb != '0) && (i_grant.width >= WIDTH_W'(WIDTH_MIN)) &&
      (i_grant.width <= WIDTH_W'(WIDTH_MAX)) && (i_grant.length >= FRAME_LEN_W'(MIN_FRAME_BYTES)))
  else $error("gfh_egr_builder: grant out of range");

  // The granted length is the frame built with the grant's own tag setting
  logic [FRAME_LEN_W-1:0] built_payload;
  logic [FRAME_LEN_W-1:0] built_raw;
  logic [FRAME_LEN_W-1:0] built_length;

  assign built_payload = FRAME_LEN_W'(grant_r.num_prb) * FRAME_LEN_W'(prb_bytes(grant_r.width));
  assign built_raw = built_payload + (grant_r.vlan ? FRAME_LEN_W'(HDR_TAGGED) :
      FRAME_LEN_W'(HDR_PLAIN));
  assign built_length = (built_raw < FRAME_LEN_W'(MIN_FRAME_BYTES)) ?
      FRAME_LEN_W'(MIN_FRAME_BYTES) : built_raw;

  a_grant_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> grant_r.length == built_length)
  else
    $error(
        "gfh_egr_builder: granted length %0d, built %0d with tag %0b",
        grant_r.length,
        built_length,
        grant_r.vlan
    );

  // Header tokens follow the tag setting of the frame at the head
  a_header_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && (phase_r == PH_HEADER) && (hdr_idx_r == 3'd1) && head.vlan |->
      token.data[8*(TYPE_AT-TOKEN_BYTES)+:16] == {TPID_8021Q[7:0], TPID_8021Q[15:8]})
  else $error("gfh_egr_builder: tagged frame without its 802.1Q tag");

  a_buf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_req && !i_buf_gnt |=> o_buf_req &&
      $stable(
      {o_buf_stream, o_buf_parity, o_buf_prb, o_buf_word}
  ))
  else $error("gfh_egr_builder: buffer request changed before its grant");

  a_quiet_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_grant_ready && !o_buf_req && !o_wr_valid);

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> desc_room);

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_pop |-> head_ready);

  a_split_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> ##SPLIT_LAT split_valid);

  a_end_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tok_valid && tok.last |-> tok.count == '0);
`endif

endmodule
