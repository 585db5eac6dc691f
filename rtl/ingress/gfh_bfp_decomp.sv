// Block-floating-point decompressor, payload bytes in and four resource elements per word out.
module gfh_bfp_decomp
  import gfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PAYLOAD BYTES, CONTEXT WITH THE FIRST BEAT
    input  logic                    i_valid,
    input  logic     [   MAC_W-1:0] i_data,
    input  logic     [         3:0] i_bytes,
    input  logic                    i_first,
    input  logic                    i_last,
    input  logic     [STREAM_W-1:0] i_stream,
    input  sym_idx_t                i_sym_idx,
    input  logic     [   PRB_W-1:0] i_start_prb,
    input  logic     [  NPRB_W-1:0] i_num_prb,
    input  logic     [ WIDTH_W-1:0] i_width,
    input  time_t                   i_arrival,
    output logic                    o_ready,

    // DECOMPRESSED WORDS
    output logic      o_valid,
    output dl_uword_t o_word,
    input  logic      i_ready,

    output logic                o_exp_ovf,
    output logic [STREAM_W-1:0] o_exp_ovf_stream
);

  localparam int unsigned RING_BYTES = 32;
  localparam int unsigned RING_PTR_W = 5;
  localparam int unsigned RING_CNT_W = RING_PTR_W + 1;
  localparam int unsigned WIN_BYTES = 24;  // three groups of eight around the read pointer
  localparam int unsigned CHUNK_BYTES = 16;  // mantissas of one output word, w bytes
  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_CNT_W = 3;
  localparam int unsigned MANT_PER_WORD = 2 * RE_PER_BEAT;
  localparam int unsigned NEED_W = 5;
  // A beat is taken only while the ring has room for eight more bytes.
  localparam logic [RING_CNT_W-1:0] READY_LIMIT = RING_CNT_W'(RING_BYTES - 8);

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    sym_idx_t            sym_idx;
    logic [PRB_W-1:0]    start_prb;
    logic [NPRB_W-1:0]   last_prb;    // num_prb - 1
    logic [WIDTH_W-1:0]  width;
    logic                raw;         // width 16, no exponent byte
    logic [NEED_W-1:0]   need_first;  // bytes of word 0, exponent included
    time_t               arrival;
  } ctx_t;

  // BYTE RING
  logic [           7:0] ring_r                           [RING_BYTES];
  logic [RING_PTR_W-1:0] wr_ptr_r;
  logic [RING_PTR_W-1:0] rd_ptr_r;
  logic [RING_CNT_W-1:0] count_r;

  // FRAME CONTEXTS, HEAD AT INDEX 0
  ctx_t                  ctxq_r                           [ CTX_DEPTH];
  logic [ CTX_CNT_W-1:0] ctx_count_r;

  // ISSUE STATE
  logic [           1:0] word_r;  // word of the PRB, 0..2
  logic [     PRB_W-1:0] prb_off_r;

  // PIPELINE ENABLE
  // The whole pipeline stops only when the skid register is full, so the enable is a flop.
  logic                  skid_valid_r;
  logic                  en;
  assign en = !skid_valid_r;

  // INPUT
  logic                  in_take;
  logic [     MAC_W-1:0] in_rotated;
  logic [RING_PTR_W-1:0] in_offset  [RING_BYTES];

  assign o_ready = i_rst_n && (count_r <= READY_LIMIT) && (ctx_count_r < CTX_CNT_W'(CTX_DEPTH));
  assign in_take = i_valid && o_ready;

  // Byte lane k of the rotated beat lands in every ring byte whose index is k mod 8.
  always_comb begin
    for (int k = 0; k < MAC_KEEP_W; k++) begin
      in_rotated[8*k+:8] = i_data[8*3'(3'(k)-wr_ptr_r[2:0])+:8];
    end
    for (int k = 0; k < RING_BYTES; k++) in_offset[k] = RING_PTR_W'(k) - wr_ptr_r;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RING_BYTES; k++) begin
      if (in_take && (in_offset[k] < RING_PTR_W'(i_bytes))) ring_r[k] <= in_rotated[8*(k%8)+:8];
    end
  end

  // ISSUE
  ctx_t              head;
  logic              head_valid;
  logic [NEED_W-1:0] need;
  logic              issue;
  logic              frame_done;
  logic              ctx_push;
  logic              ctx_pop;

  assign head = ctxq_r[0];
  assign head_valid = ctx_count_r != '0;
  assign need = (word_r == 2'd0) ? head.need_first : (head.raw ? NEED_W'(16) : NEED_W'(head.width));
  assign issue = en && head_valid && (count_r >= RING_CNT_W'(need));
  assign frame_done = issue && (word_r == 2'd2) && (prb_off_r == head.last_prb);
  assign ctx_push = in_take && i_first;
  assign ctx_pop = frame_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      count_r   <= '0;
      word_r    <= '0;
      prb_off_r <= '0;
    end else begin
      if (in_take) wr_ptr_r <= wr_ptr_r + RING_PTR_W'(i_bytes);
      if (issue) rd_ptr_r <= rd_ptr_r + RING_PTR_W'(need);
      count_r <= count_r + (in_take ? RING_CNT_W'(i_bytes) : '0) - (issue ? RING_CNT_W'(need) : '0);
      if (issue) begin
        word_r <= (word_r == 2'd2) ? 2'd0 : word_r + 1'b1;
        if (frame_done) prb_off_r <= '0;
        else if (word_r == 2'd2) prb_off_r <= prb_off_r + 1'b1;
      end
    end
  end

  // CONTEXT QUEUE
  ctx_t new_ctx;

  always_comb begin
    new_ctx.stream = i_stream;
    new_ctx.sym_idx = i_sym_idx;
    new_ctx.start_prb = i_start_prb;
    new_ctx.last_prb = i_num_prb - 1'b1;
    new_ctx.width = i_width;
    new_ctx.raw = i_width == WIDTH_W'(WIDTH_MAX);
    new_ctx.need_first = new_ctx.raw ? NEED_W'(16) : NEED_W'(i_width) + 1'b1;
    new_ctx.arrival = i_arrival;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ctx_count_r <= '0;
    else ctx_count_r <= ctx_count_r + CTX_CNT_W'(ctx_push) - CTX_CNT_W'(ctx_pop);
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      if (ctx_push && (CTX_CNT_W'(i) == ctx_count_r - CTX_CNT_W'(ctx_pop))) ctxq_r[i] <= new_ctx;
      else if (ctx_pop && (i < CTX_DEPTH - 1)) ctxq_r[i] <= ctxq_r[i+1];
    end
  end

  // S1 COARSE WINDOW, CAPTURED AT ISSUE
  // The window is taken in the issue cycle, because the bytes it frees may be rewritten from
  // the next cycle on.
  logic                    s1_valid_r;
  logic     [         7:0] s1_win_r         [WIN_BYTES];
  logic     [         2:0] s1_fine_r;
  logic                    s1_has_exp_r;
  logic                    s1_raw_r;
  logic     [ WIDTH_W-1:0] s1_width_r;
  logic     [         1:0] s1_word_r;
  logic     [   PRB_W-1:0] s1_prb_r;
  logic                    s1_frame_first_r;
  logic     [STREAM_W-1:0] s1_stream_r;
  sym_idx_t                s1_sym_idx_r;
  time_t                   s1_arrival_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else if (en) s1_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      for (int i = 0; i < WIN_BYTES; i++) begin
        s1_win_r[i] <= ring_r[{rd_ptr_r[4:3] + 2'(i / 8), 3'(i % 8)}];
      end
      s1_fine_r        <= rd_ptr_r[2:0];
      s1_has_exp_r     <= (word_r == 2'd0) && !head.raw;
      s1_raw_r         <= head.raw;
      s1_width_r       <= head.width;
      s1_word_r        <= word_r;
      s1_prb_r         <= head.start_prb + prb_off_r;
      s1_frame_first_r <= (word_r == 2'd0) && (prb_off_r == '0);
      s1_stream_r      <= head.stream;
      s1_sym_idx_r     <= head.sym_idx;
      s1_arrival_r     <= head.arrival;
    end
  end

  // S2 FINE ALIGNMENT AND EXPONENT
  logic                    s2_valid_r;
  logic     [         7:0] s2_chunk_r       [CHUNK_BYTES];
  logic     [   EXP_W-1:0] s2_exp_r;
  logic     [   EXP_W-1:0] prb_exp_r;
  logic     [ WIDTH_W-1:0] s2_width_r;
  logic                    s2_raw_r;
  logic     [         1:0] s2_word_r;
  logic     [   PRB_W-1:0] s2_prb_r;
  logic                    s2_frame_first_r;
  logic     [STREAM_W-1:0] s2_stream_r;
  sym_idx_t                s2_sym_idx_r;
  time_t                   s2_arrival_r;

  logic     [         3:0] s1_shift;
  logic     [   EXP_W-1:0] s1_exp;

  assign s1_shift = 4'(s1_fine_r) + 4'(s1_has_exp_r);
  assign s1_exp   = s1_has_exp_r ? s1_win_r[5'(s1_fine_r)][EXP_W-1:0] : (s1_raw_r ? '0 : prb_exp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else if (en) s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (en && s1_valid_r) begin
      for (int i = 0; i < CHUNK_BYTES; i++) s2_chunk_r[i] <= s1_win_r[32'(s1_shift)+i];
      if (s1_has_exp_r) prb_exp_r <= s1_exp;
      s2_exp_r         <= s1_exp;
      s2_width_r       <= s1_width_r;
      s2_raw_r         <= s1_raw_r;
      s2_word_r        <= s1_word_r;
      s2_prb_r         <= s1_prb_r;
      s2_frame_first_r <= s1_frame_first_r;
      s2_stream_r      <= s1_stream_r;
      s2_sym_idx_r     <= s1_sym_idx_r;
      s2_arrival_r     <= s1_arrival_r;
    end
  end

  // S3 MANTISSA FIELDS
  // The chunk is one MSB-first bit string of eight w-bit mantissas, I0 Q0 .. I3 Q3.
  logic                    s3_valid_r;
  logic     [SAMPLE_W-1:0] s3_mant_r        [MANT_PER_WORD];
  logic     [   EXP_W-1:0] s3_exp_r;
  logic                    s3_ovf_r;
  logic     [         1:0] s3_word_r;
  logic     [   PRB_W-1:0] s3_prb_r;
  logic                    s3_frame_first_r;
  logic     [STREAM_W-1:0] s3_stream_r;
  sym_idx_t                s3_sym_idx_r;
  time_t                   s3_arrival_r;

  logic     [SAMPLE_W-1:0] mant             [MANT_PER_WORD];

  always_comb begin
    logic [8*CHUNK_BYTES+SAMPLE_W-1:0] bits;
    logic [SAMPLE_W-1:0] field;
    bits = '0;
    for (int i = 0; i < CHUNK_BYTES; i++) bits[8*(CHUNK_BYTES-1-i)+:8] = s2_chunk_r[i];
    for (int k = 0; k < MANT_PER_WORD; k++) begin
      field = '0;
      for (int w = WIDTH_MIN; w <= WIDTH_MAX; w++) begin
        if (s2_width_r == WIDTH_W'(w)) field = bits[8*CHUNK_BYTES-(k+1)*w+:SAMPLE_W];
      end
      for (int b = 0; b < SAMPLE_W; b++) begin
        mant[k][b] = (b < int'(s2_width_r)) ? field[b] : field[4'(s2_width_r-1'b1)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else if (en) s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (en && s2_valid_r) begin
      s3_mant_r        <= mant;
      s3_exp_r         <= s2_exp_r;
      s3_ovf_r         <= !s2_raw_r && (5'(s2_exp_r) > (5'(WIDTH_MAX) - s2_width_r));
      s3_word_r        <= s2_word_r;
      s3_prb_r         <= s2_prb_r;
      s3_frame_first_r <= s2_frame_first_r;
      s3_stream_r      <= s2_stream_r;
      s3_sym_idx_r     <= s2_sym_idx_r;
      s3_arrival_r     <= s2_arrival_r;
    end
  end

  // S4 SCALING AND SATURATION
  localparam int unsigned SCALED_W = SAMPLE_W + 15;
  localparam logic signed [SAMPLE_W-1:0] SAT_MAX = 16'sh7FFF;
  localparam logic signed [SAMPLE_W-1:0] SAT_MIN = -16'sh8000;

  dl_uword_t new_word;

  always_comb begin
    logic signed [SCALED_W-1:0] scaled;
    logic signed [SAMPLE_W-1:0] sample;
    new_word.stream = s3_stream_r;
    new_word.sym_idx = s3_sym_idx_r;
    new_word.prb = s3_prb_r;
    new_word.word = s3_word_r;
    new_word.arrival = s3_arrival_r;
    new_word.data = '0;
    for (int k = 0; k < MANT_PER_WORD; k++) begin
      scaled = SCALED_W'($signed(s3_mant_r[k])) <<< s3_exp_r;
      if (scaled > SCALED_W'(SAT_MAX)) sample = SAT_MAX;
      else if (scaled < SCALED_W'(SAT_MIN)) sample = SAT_MIN;
      else sample = scaled[SAMPLE_W-1:0];
      // Mantissa 2j is the I of subcarrier j and sits in the low half of its RE.
      new_word.data[SAMPLE_W*k+:SAMPLE_W] = sample;
    end
  end

  // OUTPUT AND SKID REGISTERS
  logic      deliver;
  dl_uword_t skid_r;
  logic      ovf_seen_r;

  assign deliver = en && s3_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (!o_valid || i_ready) begin
      o_valid      <= skid_valid_r || deliver;
      skid_valid_r <= 1'b0;
    end else if (deliver) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!o_valid || i_ready) o_word <= skid_valid_r ? skid_r : new_word;
    if (deliver) skid_r <= new_word;
  end

  // EXPONENT OVERFLOW, ONCE PER FRAME
  logic ovf_new;

  assign ovf_new = deliver && s3_ovf_r && (s3_frame_first_r || !ovf_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovf_seen_r <= 1'b0;
      o_exp_ovf  <= 1'b0;
    end else begin
      o_exp_ovf <= ovf_new;
      if (deliver) ovf_seen_r <= s3_frame_first_r ? s3_ovf_r : (ovf_seen_r || s3_ovf_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ovf_new) o_exp_ovf_stream <= s3_stream_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [15:0] frame_bytes_r;
  logic [15:0] frame_bytes;
  logic [15:0] frame_expected_r;

  assign frame_bytes = (i_first ? 16'd0 : frame_bytes_r) + 16'(i_bytes);

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      frame_bytes_r <= frame_bytes;
      if (i_first) frame_expected_r <= 16'(i_num_prb) * 16'(prb_bytes(i_width));
    end
  end

  a_frame_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_take && i_last |-> frame_bytes == (i_first ? 16'(i_num_prb) * 16'(prb_bytes(
      i_width
  )) : frame_expected_r))
  else $error("gfh_bfp_decomp: payload length does not match the PRB count");

  a_beat_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_bytes != '0) && (i_bytes <= 4'd8));

  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx_push |-> (i_width >= WIDTH_W'(WIDTH_MIN)) && (i_width <= WIDTH_W'(WIDTH_MAX)));

  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RING_CNT_W'(RING_BYTES));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_word
  ));

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);
`endif

endmodule
