// Sizes, constants and the crossing beat shared by the egress sub-modules.
package gfh_egr_pkg;
  import gfh_pkg::*;

  // FRAME STORE
  localparam int unsigned STORE_WORDS = 1024;  // 16 KB
  localparam int unsigned STORE_W = 2 * MAC_W;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_WORDS);
  localparam int unsigned STORE_CNT_W = STORE_ADDR_W + 1;  // 0 to 1,024 words
  localparam int unsigned STORE_WORD_BYTES = STORE_W / 8;
  localparam int unsigned FRAME_SLOTS = 16;  // frames reserved in the store at once
  localparam int unsigned BEATS_W = FRAME_LEN_W - 2;  // beats of one frame

  // GRANT INTAKE
  localparam int unsigned DESC_DEPTH = 2;  // granted frames waiting for the sequencer
  localparam int unsigned SPLIT_LAT = 6;  // symbol index split, cycles

  // HEADER
  localparam int unsigned TOKEN_BYTES = MAC_W / 8;  // realigner input, bytes
  localparam int unsigned HDR_PLAIN = ETH_HDR_BYTES + MSG_HDR_BYTES;
  localparam int unsigned HDR_TAGGED = HDR_PLAIN + VLAN_TAG_BYTES;
  localparam int unsigned HDR_TOKENS_MAX = (HDR_TAGGED + TOKEN_BYTES - 1) / TOKEN_BYTES;
  localparam int unsigned SEQ_OFFSET = ETH_HDR_BYTES + 2;  // sequence ID byte, untagged frame
  localparam int unsigned STAMP_BEAT = SEQ_OFFSET / TOKEN_BYTES;  // same beat when tagged

  // CROSSING FIFO
  localparam int unsigned XF_DEPTH = 16;
  localparam int unsigned XF_LEVEL_W = $clog2(XF_DEPTH) + 1;
  localparam int unsigned XF_NEAR_EMPTY = 12;  // beats left in the FIFO when a release may start

  // Beat handed to the MAC side
  typedef struct packed {
    logic                last;
    logic [2:0]          tail_bytes;  // bytes in the last beat, 0 for all 8
    logic                stamp;       // beat carries the sequence ID byte
    logic                stamp_high;  // in lane 4 (tagged frame), else lane 0
    logic [STREAM_W-1:0] stream;
    logic [MAC_W-1:0]    data;
  } egr_beat_t;

  // RELEASE WINDOW CHECK
  // cycles(L + 24) = ceil((L + 24) * 0.196608) is evaluated as
  // ((L * 1610 + 46845) + ((L * 1255 + 1448) >> 11)) >> 13, exact for every 14-bit L.
  localparam int unsigned CYC_MUL_HIGH = 1610;
  localparam int unsigned CYC_ADD_HIGH = 46845;
  localparam int unsigned CYC_MUL_LOW = 1255;
  localparam int unsigned CYC_ADD_LOW = 1448;
  localparam int unsigned CYC_SHIFT_LOW = 11;
  localparam int unsigned CYC_SHIFT_HIGH = 13;
  localparam int unsigned CYC_W = 12;  // cycles of one frame, at most 3,226
  localparam int unsigned CHECK_LAT = 7;  // head frame to late flag

  // MAC SIDE
  localparam int unsigned FIRST_WAIT_MAX = 128;  // first beat waiting, MAC cycles, before a cut
  localparam int unsigned MAC_STALL_MAX = 256;  // tready low after the first beat, MAC cycles
  localparam int unsigned DONE_W = 2;  // Gray count of completed frames, to the core side

endpackage
