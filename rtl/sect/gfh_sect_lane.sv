// One stream of the section table: record queue, two-pass writer and slot storage.
module gfh_sect_lane
  import gfh_pkg::*;
  import gfh_sect_pkg::*;
#(
    parameter bit UL = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // RECORDS
    input  logic      i_push,
    input  sect_rec_t i_push_rec,
    output logic      o_full,

    // CONSUMER SLOT
    input logic      i_cons_valid,
    input slot_idx_t i_cons_slot,
    input slot_idx_t i_cons_next,

    // CARRIER SCHEDULE CHANGE OR PLAY-OUT HEAD CHOICE, TAKE NO RECORD
    input logic i_hold,

    // STREAM SIZE OF THE CONSUMER SLOT AND THE NEXT, 0 WHERE THE LAYER IS OFF
    input logic [NPRB_W-1:0] i_cons_prb,
    input logic [NPRB_W-1:0] i_next_prb,

    // LISTS OF CAPTURES BEFORE A TIME STEP STILL BEING READ
    input logic i_list_hold,

    // FIRST SYMBOL OF THE CONSUMER SLOT THAT PLAY-OUT HAS NOT STARTED
    input logic [SYM_W-1:0] i_open_sym,

    // REJECTS AND WRITER STATE
    output logic o_rej_slot,
    output logic o_rej_late,
    output logic o_rej_late_end,  // at the end of the check pass, UL only
    output logic o_rej_range,
    output logic o_rej_overlap,
    output logic o_rej_full,
    output logic o_busy,

    // MAP LOOKUP, ENTRY TWO CYCLES LATER
    input  logic                    i_lk_valid,
    input  slot_idx_t               i_lk_slot,
    input  logic        [SYM_W-1:0] i_lk_sym,
    input  logic        [PRB_W-1:0] i_lk_prb,
    output sect_entry_t             o_lk_entry,

    // ALLOCATED PRB COUNT, ONE CYCLE LATER
    input  logic                   i_ls_valid,
    input  slot_idx_t              i_ls_slot,
    input  logic      [ SYM_W-1:0] i_ls_sym,
    output logic      [NPRB_W-1:0] o_ls_alloc,

    // SECTION LIST, ONE CYCLE LATER
    input  logic                       i_list_valid,
    input  slot_idx_t                  i_list_slot,
    input  logic      [     SYM_W-1:0] i_list_sym,
    input  logic      [LIST_IDX_W-1:0] i_list_idx,
    output ul_sect_t                   o_list_sect,
    output logic      [SECT_CNT_W-1:0] o_list_count
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_CHECK,
    S_CHECK_WAIT,
    S_HELD,
    S_WRITE,
    S_WRITE_WAIT
  } state_e;

  // One row read or map word write of the writer
  typedef struct packed {
    logic check;  // check pass, else write pass
    logic [ROW_W-1:0] row;
    logic [MAP_ADDR_W-1:0] addr;
    logic [MAP_WORD_IDX_W-1:0] word;
    logic first;  // first map word of the symbol
    logic last;  // last map word of the symbol
    logic fresh;  // row not yet written for this slot
    logic row_read;
    logic map_read;
  } op_t;

  function automatic logic [ROW_W-1:0] row_of(input logic buffer, input logic [SYM_W-1:0] sym);
    row_of = buffer ? ROW_W'(SYM_PER_SLOT) + ROW_W'(sym) : ROW_W'(sym);
  endfunction

  function automatic logic [MAP_ADDR_W-1:0] map_base(input logic [ROW_W-1:0] row);
    map_base = MAP_ADDR_W'(row) * MAP_ADDR_W'(MAP_WORDS);
  endfunction

  function automatic logic [MAP_PRBS-1:0] range_mask(input logic [PRB_W-1:0] first,
                                                     input logic [PRB_W-1:0] last);
    for (int i = 0; i < MAP_PRBS; i++) begin
      range_mask[i] = (PRB_W'(i) >= first) && (PRB_W'(i) <= last);
    end
  endfunction

  // RECORD QUEUE
  logic      head_valid;
  sect_rec_t head;
  logic      pop;

  gfh_sect_queue u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push),
      .i_push_rec(i_push_rec),
      .o_full    (o_full),
      .o_valid   (head_valid),
      .o_rec     (head),
      .i_pop     (pop)
  );

  // SLOT BUFFER STATE
  // Counts are qualified by their row valid bit and need no clearing.
  slot_idx_t   [           NBUF-1:0]                  tag_r;
  logic        [           NBUF-1:0]                  tag_valid_r;
  logic        [           ROWS-1:0]                  row_valid_r;
  logic        [           ROWS-1:0][     NPRB_W-1:0] prb_cnt_r;
  logic        [           ROWS-1:0][ SECT_CNT_W-1:0] sect_cnt_r;

  // WRITER STATE
  state_e                                             state_r;
  sect_rec_t                                          rec_r;
  logic                                               buf_r;
  logic        [      MAP_WORDS-1:0][MAP_ENTRIES-1:0] mask_r;
  logic        [          ROW_W-1:0]                  row0_r;  // row of the first symbol
  logic        [     MAP_ADDR_W-1:0]                  base0_r;  // map address of that row
  logic                                               overlap_r;
  logic                                               full_r;
  logic        [          SYM_W-1:0]                  seq_sym_r;
  logic        [          ROW_W-1:0]                  seq_row_r;
  logic        [     MAP_ADDR_W-1:0]                  seq_base_r;
  logic        [ MAP_WORD_IDX_W-1:0]                  seq_word_r;
  logic        [ MAP_WORD_IDX_W-1:0]                  seq_last_word_r;
  logic                                               seq_first_r;
  logic                                               seq_fresh_r;
  logic                                               busy;
  logic                                               check_end;
  logic                                               rec_late;
  logic                                               commit;
  logic                                               sect_held;

  // OP PIPELINE
  op_t                                                op;
  logic                                               issue;
  logic                                               p1_valid_r;
  op_t                                                p1_op_r;
  logic                                               p1_row_valid;
  logic                                               p2_valid_r;
  op_t                                                p2_op_r;
  logic                                               p2_row_valid_r;
  logic        [       NPRB_MAX-1:0]                  row_q_r;
  sect_entry_t [    MAP_ENTRIES-1:0]                  map_q_r;
  logic        [    MAP_ENTRIES-1:0]                  word_mask_r;

  // STORAGE PORTS
  logic                                               row_we;
  logic        [          ROW_W-1:0]                  row_waddr;
  logic        [       NPRB_MAX-1:0]                  row_wdata;
  logic                                               row_re;
  logic        [       NPRB_MAX-1:0]                  row_rdata;
  logic                                               map_we;
  logic        [     MAP_ADDR_W-1:0]                  map_waddr;
  sect_entry_t [    MAP_ENTRIES-1:0]                  map_wdata;
  logic                                               map_re;
  logic        [     MAP_ADDR_W-1:0]                  map_raddr;
  sect_entry_t [    MAP_ENTRIES-1:0]                  map_rdata;

  // LOOKUP PIPELINE
  logic                                               lk2_read_r;
  logic        [     MAP_ADDR_W-1:0]                  lk2_addr_r;
  logic        [MAP_ENTRY_IDX_W-1:0]                  lk2_entry_r;
  logic                                               lk3_hit_r;
  logic        [MAP_ENTRY_IDX_W-1:0]                  lk3_entry_r;

  // BUFFER RETAG
  // The parity of a slot picks its buffer, so the consumer slot and the next one never share a
  // buffer. A retag waits while the writer works on that buffer, and the cleared valid bits make
  // the rows of the new slot read empty.
  slot_idx_t   [           NBUF-1:0]                  want_tag;
  logic        [           NBUF-1:0]                  retag;

  assign busy   = (state_r != S_IDLE);
  assign o_busy = busy;

  always_comb begin
    for (int b = 0; b < NBUF; b++) begin
      want_tag[b] = (i_cons_slot[0] == b[0]) ? i_cons_slot : i_cons_next;
      retag[b] = i_cons_valid && !(tag_valid_r[b] && (tag_r[b] == want_tag[b])) &&
          !(busy && (buf_r == b[0]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      for (int b = 0; b < NBUF; b++) begin
        if (retag[b]) tag_valid_r[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NBUF; b++) begin
      if (retag[b]) tag_r[b] <= want_tag[b];
    end
  end

  // HELD BUFFERS
  // A buffer retagged while the copier still reads the lists of captures from before a step keeps
  // its old tag and row valid bits on the side until the hold ends. The writer stays out of a held
  // buffer, so its counts and list entries are still those of the old slot. A second retag within
  // the hold keeps the first copy, because the writer has put nothing into the buffer since.
  logic      [NBUF-1:0]                   held_r;
  slot_idx_t [NBUF-1:0]                   held_tag_r;
  logic      [NBUF-1:0][SYM_PER_SLOT-1:0] held_rows_r;

  if (UL) begin : g_held
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r <= '0;
      end else begin
        for (int b = 0; b < NBUF; b++) begin
          if (retag[b] && i_list_hold) held_r[b] <= 1'b1;
          else if (!i_list_hold) held_r[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int b = 0; b < NBUF; b++) begin
        if (retag[b] && i_list_hold && !held_r[b]) begin
          held_tag_r[b]  <= tag_r[b];
          held_rows_r[b] <= row_valid_r[b*SYM_PER_SLOT+:SYM_PER_SLOT];
        end
      end
    end
  end else begin : g_no_held
    logic unused_hold;

    assign unused_hold = i_list_hold;
    assign held_r      = '0;
    assign held_tag_r  = '0;
    assign held_rows_r = '0;
  end

  // QUEUE HEAD
  // The carrier may have shrunk or lost the stream's layer for the head's slot while it waited, so
  // its range is tested again against the stream's size for that slot. Both compares run beside
  // the slot match.
  logic head_buf;
  logic head_is_cons;
  logic head_slot_ok;
  logic head_ready;
  logic head_late;
  logic head_range_bad;
  logic start;

  assign head_buf = head.slot[0];
  assign head_is_cons = (head.slot == i_cons_slot);
  assign head_slot_ok = i_cons_valid && (head_is_cons || (head.slot == i_cons_next));
  assign head_ready = tag_valid_r[head_buf] && (tag_r[head_buf] == head.slot);
  assign head_late = head_is_cons && (head.start_sym < i_open_sym);
  assign head_range_bad = head_is_cons ? (NPRB_W'(head.end_prb) >= i_cons_prb) :
      (NPRB_W'(head.end_prb) >= i_next_prb);
  assign start = (state_r == S_IDLE) && head_valid && !i_hold && head_slot_ok && head_ready &&
      !head_late && !head_range_bad;
  assign pop = (state_r == S_IDLE) && head_valid && !i_hold && (!head_slot_ok || head_ready);

  // OP ISSUE
  logic [MAP_WORD_IDX_W-1:0] edge_first;
  logic [MAP_WORD_IDX_W-1:0] edge_last;
  logic                      pipe_empty;
  logic                      next_fresh;
  logic                      start_fresh;

  assign edge_first  = MAP_WORD_IDX_W'(rec_r.start_prb >> MAP_ENTRY_IDX_W);
  assign edge_last   = MAP_WORD_IDX_W'(rec_r.end_prb >> MAP_ENTRY_IDX_W);
  assign pipe_empty  = !p1_valid_r && !p2_valid_r;
  assign next_fresh  = !row_valid_r[seq_row_r+ROW_W'(1)];
  assign start_fresh = !row_valid_r[row0_r];

  always_comb begin
    op = '0;
    op.check = (state_r == S_CHECK);
    op.row = seq_row_r;
    op.addr = seq_base_r + MAP_ADDR_W'(seq_word_r);
    op.word = seq_word_r;
    op.first = seq_first_r;
    op.last = op.check || (seq_word_r == seq_last_word_r);
    op.fresh = seq_fresh_r;
    op.row_read = op.check || (seq_first_r && !seq_fresh_r);
    op.map_read = !op.check && !seq_fresh_r &&
        ((seq_word_r == edge_first) || (seq_word_r == edge_last));
  end

  // The map read port belongs to the lookup in the cycle it reads, and the writer waits.
  assign issue = (state_r == S_CHECK) || ((state_r == S_WRITE) && !(op.map_read && lk2_read_r));

  // COMMIT
  // A UL section is tested for lateness again where its checks end, because a step can leave it
  // in the check pass after its first symbol has ended. From the commit until its last write is
  // readable, the lookups and lists answer for it from the record.
  assign check_end = (state_r == S_CHECK_WAIT) && pipe_empty;
  assign rec_late = UL && (rec_r.slot == i_cons_slot) && (rec_r.start_sym < i_open_sym);
  assign commit = check_end && !overlap_r && !full_r && !rec_late;
  assign sect_held = commit || (state_r == S_HELD) || (state_r == S_WRITE) ||
      (state_r == S_WRITE_WAIT);

  // WRITER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (start) state_r <= S_CHECK;
        end
        S_CHECK: begin
          if (seq_sym_r == rec_r.end_sym) state_r <= S_CHECK_WAIT;
        end
        S_CHECK_WAIT: begin
          if (pipe_empty) begin
            if (overlap_r || full_r || rec_late) state_r <= S_IDLE;
            else if (held_r[buf_r]) state_r <= S_HELD;
            else state_r <= S_WRITE;
          end
        end
        S_HELD: begin
          if (!held_r[buf_r]) state_r <= S_WRITE;
        end
        S_WRITE: begin
          if (issue && op.last && (seq_sym_r == rec_r.end_sym)) state_r <= S_WRITE_WAIT;
        end
        S_WRITE_WAIT: begin
          if (!p1_valid_r) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      rec_r     <= head;
      buf_r     <= head_buf;
      mask_r    <= range_mask(head.start_prb, head.end_prb);
      row0_r    <= row_of(head_buf, head.start_sym);
      seq_sym_r <= head.start_sym;
      seq_row_r <= row_of(head_buf, head.start_sym);
    end else if (state_r == S_CHECK) begin
      base0_r   <= map_base(row0_r);
      seq_sym_r <= seq_sym_r + SYM_W'(1);
      seq_row_r <= seq_row_r + ROW_W'(1);
    end else if ((state_r == S_CHECK_WAIT) && pipe_empty) begin
      seq_sym_r       <= rec_r.start_sym;
      seq_row_r       <= row0_r;
      seq_base_r      <= base0_r;
      seq_fresh_r     <= start_fresh;
      seq_word_r      <= start_fresh ? '0 : edge_first;
      seq_last_word_r <= start_fresh ? MAP_WORD_IDX_W'(MAP_WORDS - 1) : edge_last;
      seq_first_r     <= 1'b1;
    end else if ((state_r == S_WRITE) && issue) begin
      if (op.last) begin
        seq_sym_r       <= seq_sym_r + SYM_W'(1);
        seq_row_r       <= seq_row_r + ROW_W'(1);
        seq_base_r      <= seq_base_r + MAP_ADDR_W'(MAP_WORDS);
        seq_fresh_r     <= next_fresh;
        seq_word_r      <= next_fresh ? '0 : edge_first;
        seq_last_word_r <= next_fresh ? MAP_WORD_IDX_W'(MAP_WORDS - 1) : edge_last;
        seq_first_r     <= 1'b1;
      end else begin
        seq_word_r  <= seq_word_r + MAP_WORD_IDX_W'(1);
        seq_first_r <= 1'b0;
      end
    end
  end

  // PIPELINE STAGES 1 AND 2
  assign p1_row_valid = row_valid_r[p1_op_r.row];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= issue;
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) p1_op_r <= op;
    if (p1_valid_r) begin
      p2_op_r        <= p1_op_r;
      p2_row_valid_r <= p1_row_valid;
      word_mask_r    <= mask_r[p1_op_r.word];
    end
    if (p1_valid_r && p1_op_r.row_read) row_q_r <= row_rdata;
    if (p1_valid_r && p1_op_r.map_read) map_q_r <= map_rdata;
  end

  // CHECK PASS
  logic [MAP_PRBS-1:0] mask_flat;
  logic                row_overlap;

  assign mask_flat   = mask_r;
  assign row_overlap = p2_row_valid_r && |(row_q_r & mask_flat[NPRB_MAX-1:0]);

  always_ff @(posedge i_clk) begin
    if (start) begin
      overlap_r <= 1'b0;
      full_r    <= 1'b0;
    end else begin
      if (p1_valid_r && p1_op_r.check && p1_row_valid &&
          (sect_cnt_r[p1_op_r.row] == SECT_CNT_W'(MAX_SECT))) begin
        full_r <= 1'b1;
      end
      if (p2_valid_r && p2_op_r.check && row_overlap) overlap_r <= 1'b1;
    end
  end

  // WRITE PASS
  logic                  write_op;
  logic [    NPRB_W-1:0] prb_cnt_old;
  logic [SECT_CNT_W-1:0] sect_cnt_old;

  assign write_op     = p2_valid_r && !p2_op_r.check;
  assign prb_cnt_old  = p2_op_r.fresh ? '0 : prb_cnt_r[p2_op_r.row];
  assign sect_cnt_old = p2_op_r.fresh ? '0 : sect_cnt_r[p2_op_r.row];

  always_comb begin
    for (int e = 0; e < MAP_ENTRIES; e++) begin
      if (word_mask_r[e]) begin
        map_wdata[e].alloc   = 1'b1;
        map_wdata[e].beam_id = rec_r.beam_id;
      end else begin
        map_wdata[e] = p2_op_r.map_read ? map_q_r[e] : '0;
      end
    end
  end

  assign map_we    = write_op;
  assign map_waddr = p2_op_r.addr;
  assign row_we    = write_op && p2_op_r.first;
  assign row_waddr = p2_op_r.row;
  assign row_wdata = (p2_op_r.fresh ? '0 : row_q_r) | mask_flat[NPRB_MAX-1:0];

  always_ff @(posedge i_clk) begin
    if (row_we) begin
      prb_cnt_r[p2_op_r.row]  <= prb_cnt_old + rec_r.num_prb;
      sect_cnt_r[p2_op_r.row] <= sect_cnt_old + SECT_CNT_W'(1);
    end
  end

  // The row turns valid only after its last map word, so a fresh row reads empty until every
  // word of it has been written for the new slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
    end else begin
      for (int b = 0; b < NBUF; b++) begin
        if (retag[b]) row_valid_r[b*SYM_PER_SLOT+:SYM_PER_SLOT] <= '0;
      end
      if (write_op && p2_op_r.last) row_valid_r[p2_op_r.row] <= 1'b1;
    end
  end

  // OUTCOMES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rej_slot     <= 1'b0;
      o_rej_late     <= 1'b0;
      o_rej_late_end <= 1'b0;
      o_rej_range    <= 1'b0;
      o_rej_overlap  <= 1'b0;
      o_rej_full     <= 1'b0;
    end else begin
      o_rej_slot     <= pop && !head_slot_ok;
      o_rej_late     <= pop && head_slot_ok && head_late;
      o_rej_late_end <= check_end && !overlap_r && !full_r && rec_late;
      o_rej_range    <= pop && head_slot_ok && !head_late && head_range_bad;
      o_rej_overlap  <= check_end && overlap_r;
      o_rej_full     <= check_end && !overlap_r && full_r;
    end
  end

  // ALLOCATION ROWS
  assign row_re = issue && op.row_read;

  gfh_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(NPRB_MAX)
  ) u_rows (
      .i_clk  (i_clk),
      .i_we   (row_we),
      .i_waddr(row_waddr),
      .i_wdata(row_wdata),
      .i_re   (row_re),
      .i_raddr(op.row),
      .o_rdata(row_rdata)
  );

  // MAP
  assign map_re    = lk2_read_r || (issue && op.map_read);
  assign map_raddr = lk2_read_r ? lk2_addr_r : op.addr;

  gfh_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_WORD_W)
  ) u_map (
      .i_clk  (i_clk),
      .i_we   (map_we),
      .i_waddr(map_waddr),
      .i_wdata(map_wdata),
      .i_re   (map_re),
      .i_raddr(map_raddr),
      .o_rdata(map_rdata)
  );

  // MAP LOOKUP
  logic [ ROW_W-1:0] lk_row;
  logic              lk_hit;
  logic              lk_over;
  logic              lk2_over_r;
  logic              lk3_over_r;
  logic [BEAM_W-1:0] lk3_beam_r;

  assign lk_row = row_of(i_lk_slot[0], i_lk_sym);
  assign lk_hit = i_lk_valid && tag_valid_r[i_lk_slot[0]] && (tag_r[i_lk_slot[0]] == i_lk_slot) &&
      row_valid_r[lk_row];

  // The held section's PRBs are answered from its record. The RAM holds the same entry once it is
  // written, and no other section can own those PRBs.
  assign lk_over = UL && i_lk_valid && sect_held && (i_lk_slot == rec_r.slot) &&
      (i_lk_sym >= rec_r.start_sym) && (i_lk_sym <= rec_r.end_sym) &&
      (i_lk_prb >= rec_r.start_prb) && (i_lk_prb <= rec_r.end_prb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk2_read_r <= 1'b0;
      lk3_hit_r  <= 1'b0;
      lk2_over_r <= 1'b0;
      lk3_over_r <= 1'b0;
    end else begin
      lk2_read_r <= lk_hit;
      lk3_hit_r  <= lk2_read_r;
      lk2_over_r <= lk_over;
      lk3_over_r <= lk2_over_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_hit) begin
      lk2_addr_r  <= map_base(lk_row) + MAP_ADDR_W'(i_lk_prb[PRB_W-1:MAP_ENTRY_IDX_W]);
      lk2_entry_r <= i_lk_prb[MAP_ENTRY_IDX_W-1:0];
    end
    lk3_entry_r <= lk2_entry_r;
    lk3_beam_r  <= rec_r.beam_id;
  end

  always_comb begin
    if (lk3_over_r) begin
      o_lk_entry.alloc   = 1'b1;
      o_lk_entry.beam_id = lk3_beam_r;
    end else begin
      o_lk_entry = lk3_hit_r ? map_rdata[lk3_entry_r] : '0;
    end
  end

  // COUNT LOOKUP
  logic [ROW_W-1:0] ls_row;
  logic             ls_hit;

  assign ls_row = row_of(i_ls_slot[0], i_ls_sym);
  assign ls_hit = i_ls_valid && tag_valid_r[i_ls_slot[0]] && (tag_r[i_ls_slot[0]] == i_ls_slot) &&
      row_valid_r[ls_row];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_ls_alloc <= '0;
    else o_ls_alloc <= ls_hit ? prb_cnt_r[ls_row] : '0;
  end

  // SECTION LIST
  // During a hold a request is answered from the held copy when its slot is the held tag, and
  // from the buffer as it stands otherwise.
  if (UL) begin : g_list
    logic                      list_buf;
    logic     [     ROW_W-1:0] list_row;
    logic                      list_held;
    logic                      list_current;
    logic                      list_hit;
    ul_sect_t                  list_wdata;
    ul_sect_t                  list_rdata;
    logic     [SECT_CNT_W-1:0] list_base;
    logic                      list_over;
    logic                      list_over_entry_r;
    logic     [     SYM_W-1:0] land_sym_r;  // first symbol not yet listed for the held section

    assign list_buf = i_list_slot[0];
    assign list_row = row_of(list_buf, i_list_sym);
    assign list_held = i_list_hold && held_r[list_buf] && (held_tag_r[list_buf] == i_list_slot);
    assign list_current = tag_valid_r[list_buf] && (tag_r[list_buf] == i_list_slot) &&
        row_valid_r[list_row];
    assign list_hit = i_list_valid && (list_held ? held_rows_r[list_buf][i_list_sym] :
        list_current);

    // HELD SECTION IN THE LISTS
    // A fresh row shows its count and entry with its valid bit after the last map word, and a row
    // in use with the first word. Up to then the held section is added to the answer as the entry
    // at the stored count.
    always_ff @(posedge i_clk) begin
      if (start) land_sym_r <= head.start_sym;
      else if (write_op && (p2_op_r.fresh ? p2_op_r.last : p2_op_r.first)) begin
        land_sym_r <= land_sym_r + 1'b1;
      end
    end

    assign list_base = list_hit ? sect_cnt_r[list_row] : '0;
    assign list_over = i_list_valid && !list_held && sect_held && (i_list_slot == rec_r.slot) &&
        (i_list_sym >= land_sym_r) && (i_list_sym <= rec_r.end_sym);

    always_comb begin
      list_wdata            = '0;
      list_wdata.section_id = rec_r.section_id;
      list_wdata.start_prb  = rec_r.start_prb;
      list_wdata.num_prb    = rec_r.num_prb;
      list_wdata.beam_id    = rec_r.beam_id;
    end

    gfh_ram_1r1w #(
        .DEPTH(LIST_DEPTH),
        .WIDTH($bits(ul_sect_t))
    ) u_list (
        .i_clk  (i_clk),
        .i_we   (row_we),
        .i_waddr({p2_op_r.row, sect_cnt_old[LIST_IDX_W-1:0]}),
        .i_wdata(list_wdata),
        .i_re   (list_hit),
        .i_raddr({list_row, i_list_idx}),
        .o_rdata(list_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_list_count      <= '0;
        list_over_entry_r <= 1'b0;
      end else begin
        o_list_count      <= list_base + SECT_CNT_W'(list_over);
        list_over_entry_r <= list_over && (SECT_CNT_W'(i_list_idx) == list_base);
      end
    end

    assign o_list_sect = list_over_entry_r ? list_wdata : list_rdata;
  end else begin : g_no_list
    logic unused_list;

    assign unused_list  = ^{i_list_valid, i_list_slot, i_list_sym, i_list_idx};
    assign o_list_sect  = '0;
    assign o_list_count = '0;
  end

  // UNUSED FIELDS
  // The DL lane carries the slot in the buffer select alone, and only the UL list stores the
  // section ID.
  logic unused_fields;

  assign unused_fields = ^{
    rec_r.slot,
    rec_r.section_id,
    p2_op_r.word,
    p2_op_r.row_read,
    mask_flat[MAP_PRBS-1:NPRB_MAX]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_map_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lk2_read_r && issue && op.map_read))
  else $error("gfh_sect_lane: lookup and writer share the map read port");
  logic retag_under_writer;
  logic overlap_written;

  assign retag_under_writer = (write_op || p1_valid_r) && retag[buf_r];
  assign overlap_written = row_we && !p2_op_r.fresh && |(row_q_r & mask_flat[NPRB_MAX-1:0]);

  a_retag_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retag_under_writer)
  else $error("gfh_sect_lane: buffer retagged under the writer");
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_we |-> (sect_cnt_old < SECT_CNT_W'(
      MAX_SECT)) && ((int'(prb_cnt_old) + int'(rec_r.num_prb)) <= NPRB_MAX))
  else $error("gfh_sect_lane: layer-symbol count past its limit");
  a_no_overlap_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overlap_written)
  else $error("gfh_sect_lane: accepted section overlaps its row");
  a_outcome_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rej_slot, o_rej_late, o_rej_late_end, o_rej_range, o_rej_overlap, o_rej_full}
  ))
  else $error("gfh_sect_lane: two outcomes in one cycle");
  a_sym_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (seq_sym_r <= rec_r.end_sym))
  else $error("gfh_sect_lane: writer walked past the last symbol");
  a_pop_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> start || !head_slot_ok ||
      head_late || head_range_bad)
  else $error("gfh_sect_lane: record left the queue with no outcome");
  a_hold_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !pop)
  else $error("gfh_sect_lane: record taken while the carrier schedule changes");

  // Held copies
  logic      [NBUF-1:0]                   held_seen_r;
  slot_idx_t [NBUF-1:0]                   held_tag_seen_r;
  logic      [NBUF-1:0][SYM_PER_SLOT-1:0] held_rows_seen_r;
  logic      [NBUF-1:0]                   held_copy_moved;

  always_ff @(posedge i_clk) begin
    held_seen_r      <= held_r;
    held_tag_seen_r  <= held_tag_r;
    held_rows_seen_r <= held_rows_r;
  end

  for (genvar b = 0; b < NBUF; b++) begin : g_held_check
    assign held_copy_moved[b] = (held_tag_r[b] != held_tag_seen_r[b]) ||
        (held_rows_r[b] != held_rows_seen_r[b]);

    a_held_copy_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[b] && held_seen_r[b] |->
        !held_copy_moved[b])
    else $error("gfh_sect_lane: held copy of buffer %0d changed during the hold", b);
    a_held_only_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[b] |-> $past(i_list_hold))
    else $error("gfh_sect_lane: buffer %0d held with no hold", b);
  end

  a_held_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((state_r == S_WRITE) || write_op) |->
      !held_r[buf_r])
  else $error("gfh_sect_lane: writer in a held buffer");
  a_start_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start && head_is_cons |->
      (head.start_sym >= i_open_sym))
  else $error("gfh_sect_lane: section taken for a symbol that play-out has started or passed");
  // A held section's entry agrees with the map once written there
  a_held_entry_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lk3_over_r && lk3_hit_r &&
      map_rdata[lk3_entry_r].alloc |-> (map_rdata[lk3_entry_r].beam_id == lk3_beam_r))
  else $error("gfh_sect_lane: held section and map disagree");

  if (UL) begin : g_list_check
    // The record that answers a list request is still the writer's in the answer cycle
    a_list_record_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_list.list_over_entry_r |-> !$past(
        start
    ))
    else $error("gfh_sect_lane: list answered from a record that was replaced");
  end

  a_start_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (NPRB_W'(head.end_prb) <
      (head_is_cons ? i_cons_prb : i_next_prb)))
  else $error("gfh_sect_lane: record taken past the stream's size for its slot");
`endif

endmodule
