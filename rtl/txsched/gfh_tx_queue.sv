// Descriptor queue of one UL stream, with its head section cut into packets.
module gfh_tx_queue
  import gfh_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1,
    localparam int unsigned GEN_W   = 3,
    localparam int unsigned PKTS_W  = COUNT_W + SECT_PKTS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // STATE
    input time_t      i_base,         // now less half a period
    input half_prbs_t i_progress,
    input half_syms_t i_progress_sym,

    // ENQUEUE AND FLUSH
    input  logic                       i_enq,
    input  ul_desc_t                   i_enq_desc,
    input  logic     [SECT_PKTS_W-1:0] i_enq_pkts,
    output logic                       o_full,
    input  logic                       i_flush,
    output logic     [     PKTS_W-1:0] o_flush_pkts, // packets dropped by the flush a cycle ago

    // HEAD PACKET
    output logic                       o_eligible,
    output logic     [      GEN_W-1:0] o_gen,
    output time_t                      o_key,        // deadline less the base
    output ul_desc_t                   o_head,
    output logic     [      PRB_W-1:0] o_pkt_start,
    output logic     [     NPRB_W-1:0] o_pkt_num,
    output logic     [FRAME_LEN_W-1:0] o_pkt_len,
    output logic     [FRAME_LEN_W-1:0] o_pkt_beats,
    input  logic                       i_advance     // head packet granted or dropped
);

  localparam int unsigned PREP_LAT = 4;
  localparam int unsigned AGE_W = $clog2(PREP_LAT + 1);
  localparam int unsigned HDR_BYTES = ETH_HDR_BYTES + MSG_HDR_BYTES;

  // POINTERS
  logic [COUNT_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count;
  logic [ PKTS_W-1:0] pkts_r;  // packets still to send, head included
  logic [ PKTS_W-1:0] flush_pkts_r;
  logic [ PKTS_W-1:0] pkts_added;
  logic               pop;

  assign count = wr_ptr_r - rd_ptr_r;
  assign o_full = (count == COUNT_W'(DEPTH));
  assign pkts_added = pkts_r + (i_enq ? PKTS_W'(i_enq_pkts) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      pkts_r <= '0;
      flush_pkts_r <= '0;
    end else begin
      flush_pkts_r <= i_flush ? pkts_r : '0;
      if (i_flush) pkts_r <= '0;
      else if (i_advance && pkts_r != '0) pkts_r <= pkts_added - 1'b1;
      else pkts_r <= pkts_added;
      if (i_enq) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (i_flush) rd_ptr_r <= wr_ptr_r;
      else if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  assign o_flush_pkts = flush_pkts_r;

  // DESCRIPTOR RAM
  logic     load;
  ul_desc_t ram_rdata;

  gfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(ul_desc_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_enq),
      .i_waddr(wr_ptr_r[PTR_W-1:0]),
      .i_wdata(i_enq_desc),
      .i_re   (load),
      .i_raddr(rd_ptr_r[PTR_W-1:0]),
      .o_rdata(ram_rdata)
  );

  // HEAD
  // The head stays in the RAM until its last packet leaves, so the count above includes it.
  logic                  head_valid_r;
  logic                  load_pending_r;
  ul_desc_t              head_r;
  logic     [ PRB_W-1:0] pkt_start_r;
  logic     [NPRB_W-1:0] pkt_left_r;
  logic     [ GEN_W-1:0] gen_r;
  logic     [ AGE_W-1:0] age_r;
  logic     [NPRB_W-1:0] pkt_num_r;

  assign load = !head_valid_r && !load_pending_r && (count != '0) && !i_flush;
  assign pop  = i_advance && (pkt_left_r == pkt_num_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= 1'b0;
      load_pending_r <= 1'b0;
      gen_r          <= '0;
      age_r          <= '0;
    end else if (i_flush) begin
      head_valid_r   <= 1'b0;
      load_pending_r <= 1'b0;
      gen_r          <= gen_r + 1'b1;
      age_r          <= '0;
    end else begin
      load_pending_r <= load;
      if (load_pending_r) begin
        head_valid_r <= 1'b1;
        gen_r        <= gen_r + 1'b1;
        age_r        <= '0;
      end else if (i_advance) begin
        head_valid_r <= !pop;
        gen_r        <= gen_r + 1'b1;
        age_r        <= '0;
      end else if (age_r != AGE_W'(PREP_LAT)) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_pending_r) begin
      head_r      <= ram_rdata;
      pkt_start_r <= ram_rdata.start_prb;
      pkt_left_r  <= ram_rdata.num_prb;
    end else if (i_advance) begin
      pkt_start_r <= pkt_start_r + PRB_W'(pkt_num_r);
      pkt_left_r  <= pkt_left_r - pkt_num_r;
    end
  end

  // PACKET PREPARATION
  // Free-running stages from the head registers. Their outputs hold for the head once age_r
  // reaches PREP_LAT.
  logic  [      PRB_W-1:0] max_prbs_r;
  logic  [            5:0] prb_bytes_r;
  logic  [            5:0] hdr_bytes_r;
  logic  [      PRB_W-1:0] last_prb_r;
  logic  [FRAME_LEN_W-1:0] payload_r;
  logic  [FRAME_LEN_W-1:0] len_r;
  logic  [FRAME_LEN_W-1:0] beats_r;
  logic                    ready_r;
  time_t                   key_r;
  logic  [FRAME_LEN_W-1:0] len_raw;
  logic  [FRAME_LEN_W-1:0] len_padded;

  always_ff @(posedge i_clk) begin
    max_prbs_r <= prbs_per_packet(head_r.jumbo, head_r.width);
    prb_bytes_r <= prb_bytes(head_r.width);
    hdr_bytes_r <= 6'(HDR_BYTES) + (head_r.vlan ? 6'(VLAN_TAG_BYTES) : 6'd0);

    pkt_num_r <= (pkt_left_r < NPRB_W'(max_prbs_r)) ? pkt_left_r : NPRB_W'(max_prbs_r);

    payload_r <= FRAME_LEN_W'(pkt_num_r) * FRAME_LEN_W'(prb_bytes_r);
    last_prb_r <= pkt_start_r + PRB_W'(pkt_num_r) - 1'b1;

    len_r <= len_padded;
    beats_r <= (len_padded + FRAME_LEN_W'(7)) >> 3;
    ready_r <= (head_r.sym_idx != i_progress_sym[head_r.sym_idx[0]]) ||
        (i_progress[head_r.sym_idx[0]] > NPRB_W'(last_prb_r));

    key_r <= time_sub(head_r.deadline, i_base);
  end

  assign len_raw = FRAME_LEN_W'(hdr_bytes_r) + payload_r;
  assign len_padded = (len_raw < FRAME_LEN_W'(MIN_FRAME_BYTES)) ? FRAME_LEN_W'(MIN_FRAME_BYTES) :
      len_raw;

  assign o_eligible = head_valid_r && (age_r == AGE_W'(PREP_LAT)) && ready_r;
  assign o_gen = gen_r;
  assign o_key = key_r;
  assign o_head = head_r;
  assign o_pkt_start = pkt_start_r;
  assign o_pkt_num = pkt_num_r;
  assign o_pkt_len = len_r;
  assign o_pkt_beats = beats_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq |-> !o_full && !i_flush)
  else $error("gfh_tx_queue: enqueue into a full queue or during a flush");

  a_advance_on_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance |-> head_valid_r && (age_r == AGE_W'(PREP_LAT)) && !load_pending_r)
  else $error("gfh_tx_queue: advance without a prepared head");

  a_packet_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eligible |-> (pkt_num_r != '0) && (pkt_num_r <= pkt_left_r))
  else $error("gfh_tx_queue: packet of %0d PRBs from %0d left", pkt_num_r, pkt_left_r);

  // Every packet that leaves the head fits the MTU that its section was cut for
  logic [PRB_W-1:0] head_limit;

  assign head_limit = prbs_per_packet(head_r.jumbo, head_r.width);

  a_packet_mtu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance |-> (pkt_num_r != '0) && (pkt_num_r <= NPRB_W'(head_limit)))
  else $error("gfh_tx_queue: packet of %0d PRBs past the %0d of its MTU", pkt_num_r, head_limit);

  // The copier counted each section's packets at the same MTU, so the count runs out exactly
  // when the queue empties.
  a_packet_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((pkts_r == '0) == (count == '0)) && (PKTS_W'(count) <= pkts_r))
  else $error("gfh_tx_queue: %0d packets counted for %0d sections", pkts_r, count);
`endif

endmodule
