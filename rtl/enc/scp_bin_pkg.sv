// Binarizer types

package scp_bin_pkg;

  import scp_pkg::*;

  // Rice parameter of an item: up to 8 in a lossless frame, and one more where a sign rides
  // along as the lowest suffix bit
  localparam int unsigned RICE_M_W = 4;
  localparam int unsigned RICE_M_MAX = RICE_MAX + 1;

  // Sequencer states
  typedef enum logic [4:0] {
    StIdle,
    StMeta,
    StShape,
    StQp,
    StCbf,
    StLastX,
    StLastY,
    StGroup,
    StPass1,
    StPass2,
    StPass3,
    StSigns,
    StBlockEnd,
    StTileEnd,
    StEscape,
    StRawDrain,
    StRaw,
    StRawMeta,
    StTsFlag,
    StTsGroup,
    StTsPass1,
    StTsPass2,
    StTsPass3,
    StTsBypass
  } bin_state_e;

  // Item of a block header state, towards the binarizer
  typedef struct packed {
    logic                 ctx_valid;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic                 ctx_bin;
    logic                 term_valid;
    logic [15:0]          value;
    logic [4:0]           length;
  } bin_head_item_t;

  // Item of a transform-skip residual state
  typedef struct packed {
    logic                 valid;
    logic                 ctx_valid;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic                 ctx_bin;
    logic                 rice;
    logic [16:0]          value;
    logic [RICE_M_W-1:0]  rice_m;
  } bin_ts_item_t;

endpackage
