// Types shared by the ingress sub-modules.
package gfh_ing_pkg;
  import gfh_pkg::*;

  // FRAME STORE GEOMETRY
  localparam int unsigned STORE_WORDS = 1024;  // 16 KB of 128-bit words
  localparam int unsigned STORE_ADDR_W = 10;
  localparam int unsigned STORE_WORD_W = 2 * MAC_W;
  localparam int unsigned FRAME_WORDS_W = 10;  // words of one frame, at most 564
  localparam int unsigned DESC_DEPTH = 256;  // committed frames waiting for the parser
  localparam int unsigned DESC_ADDR_W = 8;

  // Beat carried by the crossing FIFO
  typedef struct packed {
    logic [MAC_W-1:0]      data;
    logic [MAC_KEEP_W-1:0] keep;
    logic                  last;
    logic                  err;   // MAC error flag, meaningful with last
  } ing_beat_t;

  // Committed frame, as queued in the side FIFO
  typedef struct packed {
    logic [FRAME_WORDS_W-1:0] words;
    logic [FRAME_LEN_W-1:0]   length;   // bytes
    time_t                    arrival;
  } ing_desc_t;

  // Store word on its way to the parser
  typedef struct packed {
    logic [STORE_WORD_W-1:0] data;     // frame byte 16n + i at [8i +: 8]
    logic                    first;
    logic                    last;
    logic [FRAME_LEN_W-1:0]  length;   // valid with first
    time_t                   arrival;  // valid with first
  } ing_word_t;

  // Frame classification
  typedef enum logic [2:0] {
    CLS_ACCEPT = 3'd0,
    CLS_NOT_FOR_US = 3'd1,
    CLS_MALFORMED = 3'd2,  // stream unknown
    CLS_MALFORMED_DL = 3'd3,  // counted on the DL stream
    CLS_MALFORMED_UL = 3'd4  // counted on the UL stream
  } ing_class_e;

  // Context of an accepted DL U-plane frame
  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    sym_idx_t               sym_idx;
    logic [PRB_W-1:0]       start_prb;
    logic [NPRB_W-1:0]      num_prb;
    logic [WIDTH_W-1:0]     width;
    time_t                  arrival;
    logic [FRAME_LEN_W-1:0] payload;    // bytes
  } ing_uctx_t;

endpackage
