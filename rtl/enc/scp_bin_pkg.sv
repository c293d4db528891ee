// Binarizer types

package scp_bin_pkg;

  import scp_pkg::*;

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
    StRawMeta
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

endpackage
