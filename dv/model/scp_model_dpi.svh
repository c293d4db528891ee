// Reference model imports

`ifndef SCP_MODEL_DPI_SVH
`define SCP_MODEL_DPI_SVH

// Sparse memory
import "DPI-C" function void scp_mem_reset();
import "DPI-C" function longint unsigned scp_mem_read64(input longint unsigned addr);
import "DPI-C" function void scp_mem_write64(
  input longint unsigned addr,
  input longint unsigned data,
  input byte unsigned strb
);
import "DPI-C" function void scp_mem_clear_marks(
  input longint unsigned addr,
  input longint unsigned bytes
);
import "DPI-C" function void scp_mem_store64(
  input longint unsigned addr,
  input longint unsigned data,
  input byte unsigned strb
);

// Bus faults
import "DPI-C" function void scp_model_add_fault(
  input longint unsigned low,
  input longint unsigned high,
  input int on_read,
  input int on_write
);
import "DPI-C" function void scp_model_clear_faults();

// Context-init tables
import "DPI-C" function void scp_model_reset_tables();
import "DPI-C" function int unsigned scp_model_table_word(
  input int bank,
  input int index
);
import "DPI-C" function void scp_model_set_table_word(
  input int bank,
  input int index,
  input int unsigned word
);
import "DPI-C" function int unsigned scp_model_table_id(input int bank);
import "DPI-C" function void scp_model_set_table_id(
  input int bank,
  input int unsigned id
);
import "DPI-C" function int scp_model_qp_class(input int qp);
import "DPI-C" function int unsigned scp_model_class_table_word(
  input int qp_class,
  input int index
);
import "DPI-C" function int unsigned scp_model_class_table_id(input int qp_class);

// Frames and checks
import "DPI-C" function int scp_model_make_encode(
  input  int params[48],
  output int desc  [16]
);
import "DPI-C" function int scp_model_make_decode(
  input  int params[48],
  output int desc  [16]
);
import "DPI-C" function int scp_model_check_encode(
  input int desc[16],
  input int ring_index
);
import "DPI-C" function int scp_model_check_decode(
  input int desc[16],
  input int ring_index
);
import "DPI-C" function int scp_model_expect(
  input int desc[16],
  input int ring_index
);
import "DPI-C" function longint scp_model_result(input int what);
import "DPI-C" function longint scp_model_tile_result(
  input int tile,
  input int what
);
import "DPI-C" function int scp_model_block_info(
  input  int tile,
  input  int block,
  output int info [8]
);
import "DPI-C" function int scp_model_block_levels(
  input  int tile,
  input  int block,
  output int levels[1024]
);
import "DPI-C" function int scp_model_block_coefs(
  input  int tile,
  input  int block,
  output int coefs[1024]
);
import "DPI-C" function void scp_model_set_option(
  input int option,
  input int value
);

// Unit-level calls
import "DPI-C" function void scp_model_coder_reset();
import "DPI-C" function void scp_model_coder_ctx(
  input int prob,
  input int bin
);
import "DPI-C" function void scp_model_coder_bypass(input int bin);
import "DPI-C" function void scp_model_coder_term(input int bin);
import "DPI-C" function void scp_model_coder_flush();
import "DPI-C" function longint scp_model_coder_bitpos();
import "DPI-C" function int scp_model_coder_range();
import "DPI-C" function int scp_model_coder_bytes();
import "DPI-C" function int scp_model_coder_byte(input int index);
import "DPI-C" function int scp_model_block_input(
  input int tile,
  input int block,
  output int coefs[1024]
);
import "DPI-C" function int scp_model_block_shadow(
  input int tile,
  input int block,
  output int shadow[208]
);
import "DPI-C" function int scp_model_block_ts(
  input int tile,
  input int block
);
import "DPI-C" function int scp_model_block_lag(
  input int tile,
  input int block
);
import "DPI-C" function int scp_model_block_bins(
  input  int tile,
  input  int block,
  output int counts[4]
);
import "DPI-C" function int scp_model_quantize(
  input int cfg[8],
  input int weights[64],
  input int coefs[1024],
  output int levels[1024],
  output int residuals[1024]
);
import "DPI-C" function int scp_model_wbound(
  input int lw,
  input int lh,
  input int levels[1024]
);
import "DPI-C" function int scp_model_dequantize(
  input int cfg[8],
  input int weights[64],
  input int levels[1024],
  output int coefs[1024]
);
import "DPI-C" function int scp_model_ts_quantize(
  input int cfg[8],
  input int samples[1024],
  output int levels[1024]
);
import "DPI-C" function int scp_model_ts_wbound(
  input int lw,
  input int lh,
  input int levels[1024]
);
import "DPI-C" function int scp_model_ts_dequantize(
  input int cfg[8],
  input int levels[1024],
  output int samples[1024]
);
import "DPI-C" function int scp_model_trellis(
  input int cfg[8],
  input int weights[64],
  input int coefs[1024],
  input int shadow[208],
  output int levels[1024]
);
import "DPI-C" function void scp_model_initial_shadow(
  input int bank,
  output int shadow[208]
);
import "DPI-C" function void scp_model_lane_start(
  input int bank,
  input int chroma,
  input int init_qp
);
import "DPI-C" function int scp_model_lane_block(
  input int cfg[8],
  input int weights[64],
  input int coefs[1024],
  output int levels[1024],
  output int shadow[208]
);
import "DPI-C" function void scp_model_lane_set_ts(input int on);
import "DPI-C" function int scp_model_lane_ts_block(
  input int cfg[8],
  input int samples[1024],
  output int levels[1024],
  output int shadow[208]
);

// Lossless frames
import "DPI-C" function int scp_model_recommended_rice(input int bit_depth);
import "DPI-C" function int scp_model_make_decode_of(
  input  int enc_desc[16],
  input  int params  [48],
  output int desc    [16]
);
import "DPI-C" function int scp_model_make_reencode(
  input  int dec_desc[16],
  input  int params  [48],
  output int desc    [16]
);
import "DPI-C" function int scp_model_check_lossless(
  input int enc_desc[16],
  input int dec_desc[16]
);

`endif
