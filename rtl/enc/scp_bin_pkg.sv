// Binarizer types

package scp_bin_pkg;

  import scp_pkg::*;

  // Sequencer states
  typedef enum logic [4:0] {
    StIdle,
    StMeta,
    StTail,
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

  // Group record from the level stage to the sequencer
  typedef struct packed {
    logic [GROUP_IDX_W-1:0]   group;
    logic                     flag;
    logic                     cgf_inc;
    logic                     last_group;
    logic [3:0]               start_n;
    logic                     zero_above;
    logic [15:0]              nonzero;
    logic [15:0][LEVEL_W-1:0] abs;
    logic [15:0][1:0]         rice_pass2;
    logic [15:0][1:0]         rice_pass3;
    logic [15:0][3:0]         sig_off;
    logic [15:0][4:0]         gtx_off;
    logic [15:0]              sign_code;
    logic [4:0]               sign_len;
  } bin_record_t;

endpackage
