// Sizes and record format inside the section table.
package gfh_sect_pkg;

  import gfh_pkg::*;

  // STORAGE SHAPE
  localparam int unsigned QUEUE_DEPTH = 128;  // records per lane
  localparam int unsigned NBUF = 2;  // slot buffers, selected by slot parity
  localparam int unsigned ROWS = NBUF * SYM_PER_SLOT;  // layer-symbols per lane
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned MAP_ENTRIES = 16;  // map entries per word
  localparam int unsigned MAP_WORDS = (NPRB_MAX + MAP_ENTRIES - 1) / MAP_ENTRIES;  // 18
  localparam int unsigned MAP_PRBS = MAP_WORDS * MAP_ENTRIES;  // 288
  localparam int unsigned MAP_WORD_IDX_W = $clog2(MAP_WORDS);
  localparam int unsigned MAP_ENTRY_IDX_W = $clog2(MAP_ENTRIES);
  localparam int unsigned ENTRY_W = $bits(sect_entry_t);
  localparam int unsigned MAP_WORD_W = MAP_ENTRIES * ENTRY_W;  // 176
  localparam int unsigned MAP_DEPTH = ROWS * MAP_WORDS;  // 504
  localparam int unsigned MAP_ADDR_W = $clog2(MAP_DEPTH);
  localparam int unsigned LIST_IDX_W = $clog2(MAX_SECT);
  localparam int unsigned LIST_DEPTH = ROWS * MAX_SECT;  // 1,792
  localparam int unsigned SECT_CNT_W = LIST_IDX_W + 1;  // 0..64

  // Queued section, already checked against its window and carrier
  typedef struct packed {
    slot_idx_t slot;
    logic [SYM_W-1:0] start_sym;
    logic [SYM_W-1:0] end_sym;  // last symbol, inclusive
    logic [SECT_ID_W-1:0] section_id;
    logic [PRB_W-1:0] start_prb;
    logic [PRB_W-1:0] end_prb;  // last PRB, inclusive
    logic [NPRB_W-1:0] num_prb;
    logic [BEAM_W-1:0] beam_id;
  } sect_rec_t;

  // Stream size in a configuration, 0 where the stream's layer is off, so that one PRB compare
  // also rejects a section of a removed layer
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [NPRB_W-1:0] stream_prb(input car_cfg_t cfg,
                                                   input logic [LAYER_W-1:0] layer);
    stream_prb = (int'(layer) < int'(cfg.layers)) ? cfg.prb : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
