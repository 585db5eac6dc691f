// Copies the UL section lists of each captured carrier-symbol out as per-stream descriptors.
module gfh_tx_copy
  import gfh_pkg::*;
  import gfh_sect_pkg::stream_prb;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [CYCW_W-1:0] i_txwin,

    // CAPTURE STARTS AND FLUSH
    input logic                 i_cap_start,
    input logic     [CAR_W-1:0] i_cap_start_carrier,
    input sym_idx_t             i_cap_start_sym,
    input cap_cfg_t             i_cap_start_cfg,
    input logic                 i_flush,

    // UL SECTION LISTS
    output logic                     o_list_req,
    output logic      [STREAM_W-1:0] o_list_stream,
    output slot_idx_t                o_list_slot,
    output logic      [   SYM_W-1:0] o_list_sym,
    output logic      [         5:0] o_list_idx,
    input  ul_sect_t                 i_list_sect,
    input  logic      [         6:0] i_list_count,
    output logic                     o_list_hold,    // reading lists of captures before a flush

    // DESCRIPTORS
    output logic                       o_desc_valid,
    output logic                       o_desc_unfit,   // to be dropped, not queued
    output logic     [   STREAM_W-1:0] o_desc_stream,
    output ul_desc_t                   o_desc,
    output logic     [SECT_PKTS_W-1:0] o_desc_pkts,
    output logic     [SECT_PKTS_W-1:0] o_discard_pkts  // packets dropped by a flush
);

  localparam int unsigned NEVENT = 4;
  localparam int unsigned EV_PTR_W = $clog2(NEVENT);
  localparam int unsigned DECODE_LAT = 6;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned IDX_W = 6;
  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned LAYER_CNT_W = 3;
  localparam int unsigned PROD_W = SYMIDX_W + 21;  // index times 74,899
  localparam logic [TIME_W:0] PERIOD = (TIME_W + 1)'(PERIOD_CYC);

  typedef struct packed {
    logic [CAR_W-1:0] carrier;
    sym_idx_t         sym_idx;
    cap_cfg_t         cfg;      // as captured
    logic             discard;
  } event_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_FIRST,
    ST_FIRST_WAIT,
    ST_BURST,
    ST_TAIL
  } state_e;

  // EVENT QUEUE
  // A flush marks the events still waiting, so their sections are counted and not queued.
  event_t              event_r  [NEVENT];
  logic   [EV_PTR_W:0] ev_wr_r;
  logic   [EV_PTR_W:0] ev_rd_r;
  logic                ev_empty;
  logic                ev_full;
  logic                ev_pop;
  state_e              state_r;

  assign ev_empty = (ev_wr_r == ev_rd_r);
  assign ev_full  = (ev_wr_r == {!ev_rd_r[EV_PTR_W], ev_rd_r[EV_PTR_W-1:0]});
  assign ev_pop   = (state_r == ST_IDLE) && !ev_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_wr_r <= '0;
      ev_rd_r <= '0;
      for (int e = 0; e < NEVENT; e++) event_r[e] <= '0;
    end else begin
      if (i_flush) begin
        for (int e = 0; e < NEVENT; e++) event_r[e].discard <= 1'b1;
      end
      if (i_cap_start && !ev_full) begin
        event_r[ev_wr_r[EV_PTR_W-1:0]] <= '{
            carrier: i_cap_start_carrier,
            sym_idx: i_cap_start_sym,
            cfg: i_cap_start_cfg,
            discard: 1'b0
        };
        ev_wr_r <= ev_wr_r + 1'b1;
      end
      if (ev_pop) ev_rd_r <= ev_rd_r + 1'b1;
    end
  end

  // SYMBOL DECODE
  // slot = (index * 74,899) >> 20 is exact for every index of the period.
  logic      [ CAR_W-1:0] cur_carrier_r;
  sym_idx_t               cur_idx_r;
  cap_cfg_t               cur_cfg_r;
  logic                   cur_discard_r;
  logic      [PROD_W-1:0] prod_high_r;
  logic      [PROD_W-1:0] prod_low_r;
  slot_idx_t              slot1_r;
  sym_idx_t               idx1_r;
  sym_idx_t               idx2_r;
  slot_idx_t              slot2_r;
  logic      [ SYM_W-1:0] sym2_r;
  logic      [TIME_W-1:0] air_high_r;
  logic      [TIME_W-1:0] air_low_r;
  slot_idx_t              slot3_r;
  logic      [ SYM_W-1:0] sym3_r;
  logic      [TIME_W-1:0] air_slot_r;
  logic      [      18:0] sym_end_r;
  slot_idx_t              slot4_r;
  logic      [ SYM_W-1:0] sym4_r;
  logic      [  TIME_W:0] deadline_sum_r;
  time_t                  deadline_r;

  always_ff @(posedge i_clk) begin
    prod_high_r <= (PROD_W'(cur_idx_r) << 16) + (PROD_W'(cur_idx_r) << 13) +
        (PROD_W'(cur_idx_r) << 10);
    prod_low_r <= (PROD_W'(cur_idx_r) << 7) + (PROD_W'(cur_idx_r) << 4) +
        (PROD_W'(cur_idx_r) << 1) + PROD_W'(cur_idx_r);
    idx1_r <= cur_idx_r;

    slot1_r <= SLOT_W'((prod_high_r + prod_low_r) >> 20);
    idx2_r <= idx1_r;

    slot2_r <= slot1_r;
    sym2_r <= SYM_W'(idx2_r - (SYMIDX_W'(slot1_r) << 4) + (SYMIDX_W'(slot1_r) << 1));
    air_high_r <= (TIME_W'(slot1_r) << 18) + (TIME_W'(slot1_r) << 15);
    air_low_r <= (TIME_W'(slot1_r) << 13) + (TIME_W'(slot1_r) << 12);

    slot3_r <= slot2_r;
    sym3_r <= sym2_r;
    air_slot_r <= air_high_r + air_low_r;
    sym_end_r <= 19'(SYM0_CYC) + 19'(sym2_r) * 19'(SYM_CYC);

    slot4_r <= slot3_r;
    sym4_r <= sym3_r;
    deadline_sum_r <= (TIME_W + 1)'(air_slot_r) + (TIME_W + 1)'(sym_end_r) + (TIME_W + 1)'(i_txwin);

    deadline_r <= (deadline_sum_r >= PERIOD) ? TIME_W'(deadline_sum_r - PERIOD) :
        TIME_W'(deadline_sum_r);
  end

  // LIST READS
  // Index 0 of each layer brings the count, then the rest of the list follows back to back. Every
  // layer is read, because a section on a layer that capture did not take must still be counted.
  logic      [ WAIT_W-1:0] wait_r;
  logic      [LAYER_W-1:0] layer_r;
  logic      [  IDX_W-1:0] idx_r;
  logic      [COUNT_W-1:0] count_r;
  car_cfg_t                cfg_r;
  logic                    jumbo_r;
  logic                    vlan_r;
  slot_idx_t               slot_r;
  logic      [  SYM_W-1:0] sym_r;
  time_t                   sym_deadline_r;
  logic                    req;
  logic                    resp_valid;
  logic                    first_resp;
  logic                    last_layer;

  assign req = (state_r == ST_FIRST) || (state_r == ST_BURST);
  assign last_layer = (layer_r == LAYER_W'(NLAYER - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      wait_r <= '0;
      layer_r <= '0;
      idx_r <= '0;
      count_r <= '0;
      cur_discard_r <= 1'b0;
    end else begin
      if (i_flush) cur_discard_r <= 1'b1;
      unique case (state_r)
        ST_IDLE: begin
          if (ev_pop) begin
            cur_discard_r <= event_r[ev_rd_r[EV_PTR_W-1:0]].discard || i_flush;
            wait_r <= '0;
            state_r <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          wait_r <= wait_r + 1'b1;
          if (wait_r == WAIT_W'(DECODE_LAT)) begin
            layer_r <= '0;
            state_r <= ST_FIRST;
          end
        end
        ST_FIRST: begin
          idx_r   <= IDX_W'(1);
          wait_r  <= '0;
          state_r <= ST_FIRST_WAIT;
        end
        ST_FIRST_WAIT: begin
          if (first_resp) begin
            count_r <= i_list_count;
            if (i_list_count > COUNT_W'(1)) state_r <= ST_BURST;
            else if (last_layer) state_r <= ST_IDLE;
            else begin
              layer_r <= layer_r + 1'b1;
              state_r <= ST_FIRST;
            end
          end
        end
        ST_BURST: begin
          idx_r <= idx_r + 1'b1;
          if (COUNT_W'(idx_r) == count_r - 1'b1) begin
            wait_r  <= '0;
            state_r <= ST_TAIL;
          end
        end
        ST_TAIL: begin
          wait_r <= wait_r + 1'b1;
          if (wait_r == WAIT_W'(SECT_LIST_LAT - 1)) begin
            if (last_layer) state_r <= ST_IDLE;
            else begin
              layer_r <= layer_r + 1'b1;
              state_r <= ST_FIRST;
            end
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_pop) begin
      cur_carrier_r <= event_r[ev_rd_r[EV_PTR_W-1:0]].carrier;
      cur_idx_r <= event_r[ev_rd_r[EV_PTR_W-1:0]].sym_idx;
      cur_cfg_r <= event_r[ev_rd_r[EV_PTR_W-1:0]].cfg;
    end
    if (state_r == ST_DECODE && wait_r == WAIT_W'(DECODE_LAT)) begin
      cfg_r <= cur_cfg_r.car;
      jumbo_r <= cur_cfg_r.jumbo;
      vlan_r <= cur_cfg_r.vlan;
      slot_r <= slot4_r;
      sym_r <= sym4_r;
      sym_deadline_r <= deadline_r;
    end
  end

  // HOLD
  // Marked capture starts sit at the front of the queue, because none arrives in the flush cycle
  // or the two after it.
  assign o_list_hold = ((state_r != ST_IDLE) && cur_discard_r) ||
      (!ev_empty && event_r[ev_rd_r[EV_PTR_W-1:0]].discard);

  assign o_list_req = req;
  assign o_list_stream = {cur_carrier_r, layer_r};
  assign o_list_slot = slot_r;
  assign o_list_sym = sym_r;
  assign o_list_idx = (state_r == ST_FIRST) ? '0 : idx_r;

  // RESPONSES
  logic [SECT_LIST_LAT-1:0] resp_wait_r;
  logic [SECT_LIST_LAT-1:0] resp_first_r;
  logic [     STREAM_W-1:0] resp_stream_r[SECT_LIST_LAT];
  logic [        IDX_W-1:0] resp_idx_r   [SECT_LIST_LAT];
  logic                     keep;
  logic                     unfit;
  logic [         NPRB_W:0] resp_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_wait_r  <= '0;
      resp_first_r <= '0;
    end else begin
      resp_wait_r  <= {resp_wait_r[SECT_LIST_LAT-2:0], req};
      resp_first_r <= {resp_first_r[SECT_LIST_LAT-2:0], state_r == ST_FIRST};
    end
  end

  always_ff @(posedge i_clk) begin
    resp_stream_r[0] <= o_list_stream;
    resp_idx_r[0] <= o_list_idx;
    for (int s = 1; s < SECT_LIST_LAT; s++) begin
      resp_stream_r[s] <= resp_stream_r[s-1];
      resp_idx_r[s] <= resp_idx_r[s-1];
    end
  end

  assign resp_valid = resp_wait_r[SECT_LIST_LAT-1];
  assign first_resp = resp_valid && resp_first_r[SECT_LIST_LAT-1];
  // The beam matters only to capture.
  logic unused_fields;
  assign unused_fields = ^i_list_sect.beam_id;

  assign keep = resp_valid && (COUNT_W'(resp_idx_r[SECT_LIST_LAT-1]) < i_list_count);

  // CAPTURED RANGE
  // A section accepted against another configuration of its slot, which only a carrier change
  // around a time step allows, may lie past the PRBs or layers that capture took. It is dropped
  // rather than sent with PRBs that were never captured for its symbol.
  logic [LAYER_W-1:0] resp_layer;

  assign resp_layer = resp_stream_r[SECT_LIST_LAT-1][LAYER_W-1:0];
  assign resp_end = (NPRB_W + 1)'(i_list_sect.start_prb) + (NPRB_W + 1)'(i_list_sect.num_prb);
  assign unfit = resp_end > (NPRB_W + 1)'(stream_prb(cfg_r, resp_layer));

  // PACKETS PER SECTION
  // ceil(num / k) without a divider: one more than the multiples of k below num.
  localparam int unsigned MAX_PKTS = 10;
  localparam int unsigned MULT_W = PRB_W + SECT_PKTS_W;

  logic [      PRB_W-1:0] max_prbs_r;
  logic [     MULT_W-1:0] multiple_r [MAX_PKTS-1];
  logic [SECT_PKTS_W-1:0] sect_pkts;

  always_ff @(posedge i_clk) begin
    max_prbs_r <= prbs_per_packet(jumbo_r, cfg_r.width);
    for (int j = 1; j < MAX_PKTS; j++) multiple_r[j-1] <= MULT_W'(j) * MULT_W'(max_prbs_r);
  end

  always_comb begin
    sect_pkts = SECT_PKTS_W'(1);
    for (int j = 1; j < MAX_PKTS; j++) begin
      if (MULT_W'(i_list_sect.num_prb) > multiple_r[j-1]) sect_pkts = sect_pkts + 1'b1;
    end
  end

  // DESCRIPTOR OUT
  logic                       desc_valid_r;
  logic                       desc_unfit_r;
  logic                       discard_r;
  logic     [SECT_PKTS_W-1:0] pkts_r;
  logic     [   STREAM_W-1:0] desc_stream_r;
  ul_desc_t                   desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      desc_valid_r <= keep && (unfit || (!cur_discard_r && !i_flush));
      discard_r <= keep && !unfit && (cur_discard_r || i_flush);
    end
  end

  always_ff @(posedge i_clk) begin
    desc_unfit_r <= unfit;
    desc_stream_r <= resp_stream_r[SECT_LIST_LAT-1];
    pkts_r <= sect_pkts;
    desc_r <= '{
        sym_idx: cur_idx_r,
        section_id: i_list_sect.section_id,
        start_prb: i_list_sect.start_prb,
        num_prb: i_list_sect.num_prb,
        width: cfg_r.width,
        jumbo: jumbo_r,
        vlan: vlan_r,
        deadline: sym_deadline_r
    };
  end

  // A section that reaches the output in the flush cycle itself is counted, not queued, because
  // the queues empty in that cycle.
  logic flush_out;

  assign flush_out      = desc_valid_r && !desc_unfit_r && i_flush;
  assign o_desc_valid   = desc_valid_r && !flush_out;
  assign o_desc_unfit   = desc_unfit_r;
  assign o_desc_stream  = desc_stream_r;
  assign o_desc         = desc_r;
  assign o_desc_pkts    = pkts_r;
  assign o_discard_pkts = (discard_r || flush_out) ? pkts_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every capture start behind a marked one is unmarked
  logic [EV_PTR_W:0] ev_next;

  assign ev_next = ev_rd_r + 1'b1;

  a_marked_in_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_next != ev_wr_r) && !ev_empty && !event_r[ev_rd_r[EV_PTR_W-1:0]].discard |->
        !event_r[ev_next[EV_PTR_W-1:0]].discard)
  else $error("gfh_tx_copy: marked capture start behind an unmarked one");

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_start |-> !ev_full)
  else $error("gfh_tx_copy: capture start lost, event queue full");

  // The capture unit keeps its starts out of the flush cycle
  a_no_start_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_cap_start)
  else $error("gfh_tx_copy: capture start in the flush cycle");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resp_valid |-> i_list_count <= 7'(MAX_SECT))
  else $error("gfh_tx_copy: list count %0d above the limit", i_list_count);

  a_layers_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_FIRST |-> cfg_r.layers != '0 && cfg_r.layers <= LAYER_CNT_W'(NLAYER) &&
        cfg_r.prb != '0)
  else
    $error("gfh_tx_copy: captured carrier with %0d layers and %0d PRBs", cfg_r.layers, cfg_r.prb);

  // Every queued section lies inside what capture took for its symbol
  a_queued_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !o_desc_unfit |->
        ((NPRB_W + 1)'(o_desc.start_prb) + (NPRB_W + 1)'(o_desc.num_prb) <=
         (NPRB_W + 1)'(cfg_r.prb)) && (LAYER_CNT_W'(o_desc_stream[LAYER_W-1:0]) < cfg_r.layers))
  else $error("gfh_tx_copy: section queued outside the captured PRBs or layers");
`endif

endmodule
