// Header and length checks and classification of every frame, pipelined over five stages.
module gfh_ing_check
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input cfg_t                          i_cfg,
    input car_cfg_sched_t [NCARRIER-1:0] i_car,

    // HEADER WORDS OF ONE FRAME
    input logic                                      i_hdr_valid,
    input logic  [            2:0][STORE_WORD_W-1:0] i_hdr_words,
    input logic  [FRAME_LEN_W-1:0]                   i_length,
    input time_t                                     i_arrival,
    input logic                                      i_wait,       // parser waits for this decision

    // DECISION FOR THE WAITING PARSER, HELD UNTIL THE NEXT FRAME
    output logic      o_dec_valid,
    output logic      o_dec_accept,
    output ing_uctx_t o_dec_ctx,

    // CLASSIFIED FRAME
    output logic                       o_cls_valid,
    output ing_class_e                 o_cls,
    output logic        [         3:0] o_cls_type,
    output logic        [STREAM_W-1:0] o_cls_stream,
    output logic        [   SEQ_W-1:0] o_cls_seq,
    output cplane_rec_t                o_cls_rec
);

  localparam int unsigned HDR_BYTES = 3 * STORE_WORD_W / 8;
  localparam int unsigned PAYLOAD_W = FRAME_LEN_W;  // 273 PRBs of 48 bytes fit

  // Header fields still needed after the field checks
  typedef struct packed {
    logic [3:0]           msg_type;
    logic [CAR_W-1:0]     carrier;
    logic [LAYER_W-1:0]   layer;
    logic [SEQ_W-1:0]     seq_id;
    logic [SYM_W-1:0]     start_sym;
    logic [SYM_W-1:0]     num_sym;
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0]     start_prb;
    logic [NPRB_W-1:0]    num_prb;
    logic [WIDTH_W-1:0]   width;
    logic [BEAM_W-1:0]    beam_id;
  } fields_t;

  // Only the Ethertype of the configuration is checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t unused_cfg;
  assign unused_cfg = i_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // P1 TAG, ETHERTYPE AND HEADER ALIGNMENT
  logic [7:0] frame_byte[HDR_BYTES];

  always_comb begin
    for (int i = 0; i < HDR_BYTES; i++) frame_byte[i] = i_hdr_words[i/16][8*(i%16)+:8];
  end

  logic                       p1_valid_r;
  logic                       p1_wait_r;
  logic                       p1_tagged_r;
  logic                       p1_eth_ok_r;
  logic                       p1_fits_r;
  msg_hdr_t                   p1_hdr_r;
  logic     [FRAME_LEN_W-1:0] p1_length_r;
  time_t                      p1_arrival_r;

  logic     [           15:0] tpid;
  logic                       has_vlan;
  logic     [           15:0] ethertype;
  logic     [          127:0] hdr_bits;

  always_comb begin
    tpid = {frame_byte[12], frame_byte[13]};
    has_vlan = tpid == TPID_8021Q;
    ethertype = has_vlan ? {frame_byte[16], frame_byte[17]} : tpid;
    for (int i = 0; i < MSG_HDR_BYTES; i++) begin
      hdr_bits[127-8*i-:8] = has_vlan ? frame_byte[ETH_HDR_BYTES+VLAN_TAG_BYTES+i] :
          frame_byte[ETH_HDR_BYTES+i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p1_valid_r <= 1'b0;
    else p1_valid_r <= i_hdr_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) begin
      p1_wait_r <= i_wait;
      p1_tagged_r <= has_vlan;
      p1_eth_ok_r  <= (ethertype == i_cfg.ethertype) &&
          (i_length >= FRAME_LEN_W'(has_vlan ? ETH_HDR_BYTES + VLAN_TAG_BYTES : ETH_HDR_BYTES));
      p1_fits_r    <= i_length >= FRAME_LEN_W'(has_vlan ?
          ETH_HDR_BYTES + VLAN_TAG_BYTES + MSG_HDR_BYTES : ETH_HDR_BYTES + MSG_HDR_BYTES);
      p1_hdr_r <= msg_hdr_t'(hdr_bits);
      p1_length_r <= i_length;
      p1_arrival_r <= i_arrival;
    end
  end

  // P2 FIELD CHECKS
  logic                      p2_valid_r;
  logic                      p2_wait_r;
  logic                      p2_tagged_r;
  logic                      p2_eth_ok_r;
  logic                      p2_unknown_r;  // no stream to count on
  logic                      p2_fields_ok_r;
  logic                      p2_dl_u_r;
  fields_t                   p2_hdr_r;
  logic    [     SLOT_W-1:0] p2_slot_frame_r;
  logic    [            4:0] p2_slot_sub_r;
  logic    [            5:0] p2_prb_bytes_r;
  logic    [           16:0] p2_prb_end_r;
  logic    [FRAME_LEN_W-1:0] p2_length_r;
  time_t                     p2_arrival_r;

  logic                      type_c;
  logic                      type_dl_u;
  logic                      fields_ok;

  always_comb begin
    type_c = (p1_hdr_r.msg_type == MSG_DL_C) || (p1_hdr_r.msg_type == MSG_UL_C);
    type_dl_u = p1_hdr_r.msg_type == MSG_DL_U;
    fields_ok = (p1_hdr_r.version == MSG_VERSION) && (p1_hdr_r.subframe <= 4'd9) &&
        (p1_hdr_r.slot <= 4'd1) && (p1_hdr_r.start_sym <= 4'd13) && (p1_hdr_r.section_rsvd == '0) &&
        (p1_hdr_r.start_prb <= 16'(NPRB_MAX - 1)) && (p1_hdr_r.num_prb != '0) &&
        (p1_hdr_r.num_prb <= 16'(NPRB_MAX)) && (p1_hdr_r.width >= 8'(WIDTH_MIN)) &&
        (p1_hdr_r.width <= 8'(WIDTH_MAX)) && (p1_hdr_r.rsvd == '0) && (p1_hdr_r.beam_rsvd == '0);
    if (type_dl_u) fields_ok = fields_ok && (p1_hdr_r.num_sym == 4'd1) && (p1_hdr_r.beam_id == '0);
    else
      fields_ok = fields_ok && (p1_hdr_r.num_sym != '0) &&
          ((5'(p1_hdr_r.start_sym) + 5'(p1_hdr_r.num_sym)) <= 5'(SYM_PER_SLOT));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p2_valid_r <= 1'b0;
    else p2_valid_r <= p1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_wait_r           <= p1_wait_r;
      p2_tagged_r         <= p1_tagged_r;
      p2_eth_ok_r         <= p1_eth_ok_r;
      p2_unknown_r        <= !p1_fits_r || (p1_hdr_r.stream_rsvd != '0) ||
          (int'(p1_hdr_r.layer) >= NLAYER) || !(type_c || type_dl_u);
      p2_fields_ok_r      <= fields_ok;
      p2_dl_u_r           <= type_dl_u;
      p2_hdr_r.msg_type   <= p1_hdr_r.msg_type;
      p2_hdr_r.carrier    <= p1_hdr_r.carrier;
      p2_hdr_r.layer      <= p1_hdr_r.layer[LAYER_W-1:0];
      p2_hdr_r.seq_id     <= p1_hdr_r.seq_id;
      p2_hdr_r.start_sym  <= p1_hdr_r.start_sym;
      p2_hdr_r.num_sym    <= p1_hdr_r.num_sym;
      p2_hdr_r.section_id <= p1_hdr_r.section_id;
      p2_hdr_r.start_prb  <= p1_hdr_r.start_prb[PRB_W-1:0];
      p2_hdr_r.num_prb    <= p1_hdr_r.num_prb[NPRB_W-1:0];
      p2_hdr_r.width      <= p1_hdr_r.width[WIDTH_W-1:0];
      p2_hdr_r.beam_id    <= p1_hdr_r.beam_id;
      p2_slot_frame_r     <= SLOT_W'(p1_hdr_r.frame) * SLOT_W'(SLOT_PER_FRAME);
      p2_slot_sub_r       <= {p1_hdr_r.subframe, 1'b0} + 5'(p1_hdr_r.slot[0]);
      p2_prb_bytes_r      <= prb_bytes(p1_hdr_r.width[WIDTH_W-1:0]);
      p2_prb_end_r        <= 17'(p1_hdr_r.start_prb) + 17'(p1_hdr_r.num_prb);
      p2_length_r         <= p1_length_r;
      p2_arrival_r        <= p1_arrival_r;
    end
  end

  // P3 SLOT AND PAYLOAD SIZE
  logic                        p3_valid_r;
  logic                        p3_wait_r;
  logic                        p3_tagged_r;
  logic                        p3_eth_ok_r;
  logic                        p3_unknown_r;
  logic                        p3_fields_ok_r;
  logic                        p3_dl_u_r;
  fields_t                     p3_hdr_r;
  slot_idx_t                   p3_slot_r;
  logic      [  PAYLOAD_W-1:0] p3_payload_r;
  logic      [           16:0] p3_prb_end_r;
  logic      [FRAME_LEN_W-1:0] p3_length_r;
  time_t                       p3_arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p3_valid_r <= 1'b0;
    else p3_valid_r <= p2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_wait_r <= p2_wait_r;
      p3_tagged_r <= p2_tagged_r;
      p3_eth_ok_r <= p2_eth_ok_r;
      p3_unknown_r <= p2_unknown_r;
      p3_fields_ok_r <= p2_fields_ok_r;
      p3_dl_u_r <= p2_dl_u_r;
      p3_hdr_r <= p2_hdr_r;
      p3_slot_r <= p2_slot_frame_r + SLOT_W'(p2_slot_sub_r);
      p3_payload_r <= p2_dl_u_r ? PAYLOAD_W'(p2_hdr_r.num_prb) * PAYLOAD_W'(p2_prb_bytes_r) : '0;
      p3_prb_end_r <= p2_prb_end_r;
      p3_length_r <= p2_length_r;
      p3_arrival_r <= p2_arrival_r;
    end
  end

  // P4 CARRIER CONFIGURATION, EXPECTED LENGTH, SYMBOL INDEX
  logic                        p4_valid_r;
  logic                        p4_wait_r;
  logic                        p4_eth_ok_r;
  logic                        p4_unknown_r;
  logic                        p4_fields_ok_r;
  logic                        p4_dl_u_r;
  fields_t                     p4_hdr_r;
  slot_idx_t                   p4_slot_r;
  car_cfg_t                    p4_car_r;
  logic      [  PAYLOAD_W-1:0] p4_expected_r;
  logic      [  PAYLOAD_W-1:0] p4_payload_r;
  logic      [           16:0] p4_prb_end_r;
  sym_idx_t                    p4_sym_idx_r;
  logic      [FRAME_LEN_W-1:0] p4_length_r;
  time_t                       p4_arrival_r;

  logic      [  PAYLOAD_W-1:0] content_len;

  assign content_len = p3_payload_r + PAYLOAD_W'(p3_tagged_r ?
      ETH_HDR_BYTES + VLAN_TAG_BYTES + MSG_HDR_BYTES : ETH_HDR_BYTES + MSG_HDR_BYTES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p4_valid_r <= 1'b0;
    else p4_valid_r <= p3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (p3_valid_r) begin
      p4_wait_r <= p3_wait_r;
      p4_eth_ok_r <= p3_eth_ok_r;
      p4_unknown_r <= p3_unknown_r;
      p4_fields_ok_r <= p3_fields_ok_r;
      p4_dl_u_r <= p3_dl_u_r;
      p4_hdr_r <= p3_hdr_r;
      p4_slot_r <= p3_slot_r;
      p4_car_r <= car_cfg_for_slot(i_car[p3_hdr_r.carrier], p3_slot_r);
      p4_expected_r  <= (content_len < PAYLOAD_W'(MIN_FRAME_BYTES)) ?
          PAYLOAD_W'(MIN_FRAME_BYTES) : content_len;
      p4_payload_r <= p3_payload_r;
      p4_prb_end_r <= p3_prb_end_r;
      p4_sym_idx_r <= SYMIDX_W'(p3_slot_r) * SYMIDX_W'(SYM_PER_SLOT) +
          SYMIDX_W'(p3_hdr_r.start_sym);
      p4_length_r <= p3_length_r;
      p4_arrival_r <= p3_arrival_r;
    end
  end

  // P5 CLASSIFICATION
  logic       car_on;
  logic       enabled;
  logic       car_ok;
  logic       length_ok;
  ing_class_e cls;

  assign car_on = p4_car_r.prb != '0;
  assign enabled = car_on && (int'(p4_hdr_r.layer) < int'(p4_car_r.layers));
  assign car_ok = (p4_prb_end_r <= 17'(p4_car_r.prb)) && (p4_hdr_r.width == p4_car_r.width);
  assign length_ok = p4_length_r == p4_expected_r;

  // The carrier's range and width apply only while the carrier is enabled, so a disabled carrier
  // reads as not for us.
  always_comb begin
    ing_class_e stream_malformed;
    stream_malformed = (p4_hdr_r.msg_type == MSG_UL_C) ? CLS_MALFORMED_UL : CLS_MALFORMED_DL;
    if (!p4_eth_ok_r) cls = CLS_NOT_FOR_US;
    else if (p4_unknown_r) cls = CLS_MALFORMED;
    else if (!p4_fields_ok_r || !length_ok) cls = stream_malformed;
    else if (car_on && !car_ok) cls = stream_malformed;
    else if (!enabled) cls = CLS_NOT_FOR_US;
    else cls = CLS_ACCEPT;
  end

  logic p5_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p5_valid_r  <= 1'b0;
      o_dec_valid <= 1'b0;
    end else begin
      p5_valid_r  <= p4_valid_r;
      o_dec_valid <= p4_valid_r && p4_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p4_valid_r) begin
      o_dec_accept         <= (cls == CLS_ACCEPT) && p4_dl_u_r;
      o_dec_ctx.stream     <= {p4_hdr_r.carrier, p4_hdr_r.layer};
      o_dec_ctx.sym_idx    <= p4_sym_idx_r;
      o_dec_ctx.start_prb  <= p4_hdr_r.start_prb;
      o_dec_ctx.num_prb    <= p4_hdr_r.num_prb;
      o_dec_ctx.width      <= p4_hdr_r.width;
      o_dec_ctx.arrival    <= p4_arrival_r;
      o_dec_ctx.payload    <= p4_payload_r;

      o_cls                <= cls;
      o_cls_type           <= p4_hdr_r.msg_type;
      o_cls_stream         <= {p4_hdr_r.carrier, p4_hdr_r.layer};
      o_cls_seq            <= p4_hdr_r.seq_id;
      o_cls_rec.stream     <= {p4_hdr_r.carrier, p4_hdr_r.layer};
      o_cls_rec.slot       <= p4_slot_r;
      o_cls_rec.start_sym  <= p4_hdr_r.start_sym;
      o_cls_rec.num_sym    <= p4_hdr_r.num_sym;
      o_cls_rec.section_id <= p4_hdr_r.section_id;
      o_cls_rec.start_prb  <= p4_hdr_r.start_prb;
      o_cls_rec.num_prb    <= p4_hdr_r.num_prb;
      o_cls_rec.width      <= p4_hdr_r.width;
      o_cls_rec.beam_id    <= p4_hdr_r.beam_id;
      o_cls_rec.arrival    <= p4_arrival_r;
    end
  end

  assign o_cls_valid = p5_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !p4_valid_r |=> $stable(
      o_dec_accept
  ) && $stable(
      o_dec_ctx
  ));

  a_accept_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4_valid_r && (cls == CLS_ACCEPT) |-> p4_length_r <= FRAME_LEN_W'(MAX_FRAME_BYTES));
`endif

endmodule
