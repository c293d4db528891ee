// Testbench shared definitions

package scp_tb_pkg;

  import scp_pkg::*;

  // Reference model
  `include "scp_model_dpi.svh"

  // Register offsets
  localparam logic [12:0] REG_ID = 13'h000;
  localparam logic [12:0] REG_CONFIG = 13'h004;
  localparam logic [12:0] REG_STATUS = 13'h008;
  localparam logic [12:0] REG_RING_PROD = 13'h010;
  localparam logic [12:0] REG_RING_CONS = 13'h014;
  localparam logic [12:0] REG_DOORBELL = 13'h018;
  localparam logic [12:0] REG_COMPLETE = 13'h01C;
  localparam logic [12:0] REG_IRQ_STATUS = 13'h020;
  localparam logic [12:0] REG_IRQ_ENABLE = 13'h024;
  localparam logic [12:0] REG_LAST_STATUS = 13'h028;
  localparam logic [12:0] REG_LAST_BYTES = 13'h02C;
  localparam logic [12:0] REG_TABLE_ID0 = 13'h030;
  localparam logic [12:0] REG_TABLE_ID1 = 13'h034;
  localparam logic [12:0] REG_RING = 13'h100;
  localparam logic [12:0] REG_TABLE0 = 13'h1000;
  localparam logic [12:0] REG_TABLE1 = 13'h1800;
  localparam logic [12:0] REG_UNMAPPED = 13'h0F0;

  localparam int unsigned RING_SLOT_BYTES = 64;
  localparam int unsigned APB_TIMEOUT = 4000;
  localparam longint unsigned FRAME_TIMEOUT = 2_000_000;
  localparam longint unsigned REGION_BYTES = 64'h0100_0000;
  localparam longint unsigned REGION_BASE = 64'h01_0000_0000;
  localparam int unsigned NUM_REGIONS = 64;
  localparam int MAX_BLOCK_REPORTS = 4;
  localparam int unsigned STREAM_INDEX_OFFSET = 256;

  // Throughput frame and the requirements' targets per lane
  localparam int unsigned THROUGHPUT_BLOCKS = 64;
  localparam real TARGET_QUANT = 1.8;
  localparam real TARGET_CODER = 1.5;
  localparam real TARGET_DECODER = 1.2;

  localparam logic [31:0] ID_VALUE = 32'h5343_0100;

  // Descriptor words
  localparam int unsigned D_CTRL = 0;
  localparam int unsigned D_SIZE = 1;
  localparam int unsigned D_TILES = 2;
  localparam int unsigned D_BUDGET = 3;
  localparam int unsigned D_COEF_LO = 4;
  localparam int unsigned D_COEF_HI = 5;
  localparam int unsigned D_STREAM_LO = 6;
  localparam int unsigned D_STREAM_HI = 7;
  localparam int unsigned D_SCALING_LO = 8;
  localparam int unsigned D_SCALING_HI = 9;
  localparam int unsigned D_RECORD_LO = 10;
  localparam int unsigned D_RECORD_HI = 11;
  localparam int unsigned D_STREAM_SIZE = 12;
  localparam int unsigned D_COEF_SIZE = 13;
  localparam int unsigned D_CAP_TABLE_LO = 14;
  localparam int unsigned D_CAP_TABLE_HI = 15;

  // Interrupt and status bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_DESC = 2;
  localparam logic [15:0] FS_TAIL_ESCAPE = 16'h2000;

  // Model parameter slots
  localparam int unsigned P_SEED = 0;
  localparam int unsigned P_CHROMA = 1;
  localparam int unsigned P_BIT_DEPTH = 2;
  localparam int unsigned P_QUANT = 3;
  localparam int unsigned P_SCALING = 4;
  localparam int unsigned P_QP = 5;
  localparam int unsigned P_TILE_COLS = 6;
  localparam int unsigned P_TILE_ROWS = 7;
  localparam int unsigned P_BLOCKS = 8;
  localparam int unsigned P_SHAPE = 9;
  localparam int unsigned P_LW = 10;
  localparam int unsigned P_LH = 11;
  localparam int unsigned P_BUDGET = 12;
  localparam int unsigned P_CASE = 13;
  localparam int unsigned P_BANK = 14;
  localparam int unsigned P_ROW_EVERY = 15;
  localparam int unsigned P_COEF_LO = 16;
  localparam int unsigned P_STREAM_LO = 18;
  localparam int unsigned P_SCALING_LO = 20;
  localparam int unsigned P_RECORD_LO = 22;
  localparam int unsigned P_CORRUPT = 24;
  localparam int unsigned P_CORRUPT_SEED = 25;
  localparam int unsigned P_WIDTH = 26;
  localparam int unsigned P_HEIGHT = 27;
  localparam int unsigned P_AMPLITUDE = 28;
  localparam int unsigned P_QP_MODE = 29;
  localparam int unsigned P_COEF_SIZE = 30;
  localparam int unsigned P_TS = 32;
  localparam int unsigned P_TS_SHARE = 33;
  localparam int unsigned P_TS_LW = 34;
  localparam int unsigned P_TS_LH = 35;
  localparam int unsigned P_TS_CONTENT = 36;
  localparam int unsigned PARAM_SLOTS = 48;

  localparam int SHAPE_RANDOM = 0;
  localparam int SHAPE_DENSE = 1;
  localparam int SHAPE_FIXED = 2;
  localparam int SHAPE_RUNS = 3;
  localparam int SHAPE_OVERLAY = 4;
  localparam int SHAPE_TS_DENSE = 5;
  localparam int SHAPE_LAG = 6;
  localparam int SHAPE_SMALL = 7;

  localparam int CASE_NONE = 0;
  localparam int CASE_CARRY = 1;
  localparam int CASE_BUDGET = 2;
  localparam int CASE_SDH_DIST = 3;
  localparam int CASE_SDH_MOVE = 4;
  localparam int CASE_CLAMP = 5;
  localparam int CASE_SDH_LIMIT = 6;
  localparam int CASE_ESCAPE = 7;
  localparam int CASE_BAD_HEADER = 8;
  localparam int CASE_DIR_SHORT = 9;
  localparam int CASE_DEQ_CLIP = 10;
  localparam int CASE_TS_64 = 11;
  localparam int CASE_TS_OFF = 12;
  localparam int CASE_TS_FULL = 13;
  localparam int CASE_TITLE_CARD = 14;

  localparam int CORRUPT_NONE = 0;
  localparam int CORRUPT_FLIP = 1;
  localparam int CORRUPT_TRUNCATE = 2;
  localparam int CORRUPT_HEADER = 3;
  localparam int CORRUPT_INDEX = 4;
  localparam int CORRUPT_TABLE_ID = 5;
  localparam int CORRUPT_SLOT = 6;
  localparam int CORRUPT_COEF_SIZE = 7;
  localparam int CORRUPT_MAGIC = 8;
  localparam int CORRUPT_WEIGHT = 9;
  localparam int CORRUPT_TS_BYTE = 10;
  localparam int CORRUPT_TS_VERSION = 11;
  localparam int CORRUPT_TS_DEPTH = 12;
  localparam int CORRUPT_TS_TABLE = 13;

  // Model result slots
  localparam int R_FRAME_STATUS = 0;
  localparam int R_BYTES = 1;
  localparam int R_CHECK_CODE = 2;
  localparam int R_IRQ = 3;
  localparam int R_RECORD = 4;
  localparam int R_TILES = 5;
  localparam int R_ESCAPED = 6;
  localparam int R_CAP = 7;
  localparam int R_BINS = 8;
  localparam int R_CTX_BINS = 9;
  localparam int R_BYPASS_BINS = 10;
  localparam int R_TS_BLOCKS = 11;
  localparam int R_CAP_WAITS = 16;

  localparam int OPT_RATE_CONTROL = 0;
  localparam int OPT_CAP_CHECK = 1;
  localparam int OPT_MAX_PRINT = 2;
  localparam int OPT_TS_BOUND_ALL = 4;
  localparam int OPT_CAP_RULE_EARLIER = 5;

  // Model tile result slots
  localparam int T_STATUS = 0;
  localparam int T_BYTES = 1;
  localparam int T_BLOCKS = 2;
  localparam int T_FIRST_QP = 3;
  localparam int T_FINAL_QP = 4;
  localparam int T_ESCAPED = 5;
  localparam int T_BINS = 6;
  localparam int T_CTX_BINS = 7;
  localparam int T_BYPASS_BINS = 8;
  localparam int T_TS_BLOCKS = 9;
  localparam int T_COEFS = 10;
  localparam int T_CODED_COEFS = 11;
  localparam int T_TERM_BINS = 12;
  localparam int T_CAP_WAITS = 17;
  localparam int T_KIND_BINS = 24;

  // Model block information slots
  localparam int B_LW = 0;
  localparam int B_LH = 1;
  localparam int B_COMP = 2;
  localparam int B_ROW_START = 3;
  localparam int B_QP = 4;
  localparam int B_ESCAPED = 5;
  localparam int B_BITPOS = 6;
  localparam int B_WBOUND = 7;

  typedef int params_t[PARAM_SLOTS];
  typedef int desc_t[16];

  // Seeded generator, the xorshift of the synthetic test frames
  class scp_tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Descriptor field helpers
  function automatic longint unsigned desc_addr(desc_t desc, int unsigned word);
    return {24'h0, desc[word+1][7:0], desc[word]};
  endfunction

  function automatic void desc_set_addr(ref desc_t desc, input int unsigned word,
                                        input longint unsigned addr);
    desc[word]   = int'(addr[31:0]);
    desc[word+1] = int'({24'h0, addr[39:32]});
  endfunction

  function automatic logic [16*32-1:0] desc_pack(desc_t desc);
    logic [16*32-1:0] packed_desc;
    foreach (desc[w]) packed_desc[32*w+:32] = desc[w];
    return packed_desc;
  endfunction

  function automatic int unsigned desc_tiles(desc_t desc);
    return desc[D_TILES][7:0] * desc[D_TILES][15:8];
  endfunction

  // Memory access through the model, in little-endian bytes
  function automatic int unsigned mem_read32(longint unsigned addr);
    longint unsigned word;
    word = scp_mem_read64(addr & ~64'h7);
    return addr[2] ? word[63:32] : word[31:0];
  endfunction

  function automatic void mem_write32(longint unsigned addr, int unsigned data);
    longint unsigned word;
    byte unsigned strb;
    word = addr[2] ? {data, 32'h0} : {32'h0, data};
    strb = addr[2] ? 8'hF0 : 8'h0F;
    scp_mem_write64(addr & ~64'h7, word, strb);
  endfunction

  function automatic byte unsigned mem_read8(longint unsigned addr);
    longint unsigned word;
    word = scp_mem_read64(addr & ~64'h7);
    return byte'(word >> (8 * addr[2:0]));
  endfunction

  function automatic void mem_write8(longint unsigned addr, byte unsigned data);
    longint unsigned word;
    byte unsigned strb;
    word = longint'(data) << (8 * addr[2:0]);
    strb = 8'h1 << addr[2:0];
    scp_mem_write64(addr & ~64'h7, word, strb);
  endfunction

  // Blocks seen by the level monitors, by frame region, tile and block
  typedef int value_list_t[$];
  value_list_t enc_levels[longint];
  value_list_t dec_coefs[longint];

  function automatic longint unsigned region_of(longint unsigned addr);
    return (addr - REGION_BASE) / REGION_BYTES;
  endfunction

  function automatic longint block_key(longint unsigned addr, int tile, int block);
    return longint'((region_of(addr) << 32) | (longint'(tile) << 20) | longint'(block));
  endfunction

  function automatic void forget_region(longint unsigned addr);
    longint keys[$];
    foreach (enc_levels[k]) if ((k >> 32) == region_of(addr)) keys.push_back(k);
    foreach (keys[i]) enc_levels.delete(keys[i]);
    keys.delete();
    foreach (dec_coefs[k]) if ((k >> 32) == region_of(addr)) keys.push_back(k);
    foreach (keys[i]) dec_coefs.delete(keys[i]);
  endfunction

  // Position of a diagonal scan index in an array of width by height
  function automatic void diagonal_position(int index, int width, int height, output int x,
                                            output int y);
    int n;
    n = 0;
    for (int d = 0; d <= width + height - 2; d++) begin
      for (int column = 0; column < width; column++) begin
        if (d - column >= 0 && d - column < height) begin
          if (n == index) begin
            x = column;
            y = d - column;
            return;
          end
          n++;
        end
      end
    end
    x = 0;
    y = 0;
  endfunction

  // Bytes one frame may write, from its descriptor and the stream and record formats
  class scp_tb_write_region;
    localparam int unsigned MaxTiles = 64;

    bit decode;
    int unsigned tiles;
    longint unsigned data_low;
    longint unsigned data_high;
    longint unsigned record_low;
    longint unsigned slot_base;
    longint unsigned cap;
    longint unsigned slot_start[MaxTiles+1];
    longint unsigned slot_end[MaxTiles];
    bit [3:0] prefix_seen[MaxTiles];
    logic [31:0] prefix[MaxTiles];
    bit record_seen[RECORD_BYTES];
    int unsigned record_count;
    bit slots_checked;

    function new(logic [16*32-1:0] desc);
      longint unsigned stream;
      longint unsigned budget_bytes;
      longint unsigned sum;
      longint unsigned cap_table;
      decode = desc[0];
      stream = {24'h0, desc[32*D_STREAM_HI+:8], desc[32*D_STREAM_LO+:32]};
      record_low = {24'h0, desc[32*D_RECORD_HI+:8], desc[32*D_RECORD_LO+:32]};
      record_count = 0;
      slots_checked = 1'b0;
      cap = 0;
      foreach (slot_end[t]) begin
        slot_end[t] = 0;
        prefix_seen[t] = '0;
        prefix[t] = '0;
      end
      foreach (record_seen[i]) record_seen[i] = 1'b0;

      if (!decode) begin
        // Encode: stream header and one slot a tile, of the equal cap or of the tile's cap in the
        // table, which is in memory from before the submission
        tiles = desc[32*D_TILES+:8] * desc[32*D_TILES+8+:8];
        budget_bytes = longint'(desc[32*D_BUDGET+:32]) / 8;
        cap_table = {24'h0, desc[32*D_CAP_TABLE_HI+:8], desc[32*D_CAP_TABLE_LO+:32]};
        if (tiles >= 1 && tiles <= MaxTiles && budget_bytes > STREAM_HDR_BYTES) begin
          cap = ((budget_bytes - STREAM_HDR_BYTES) / tiles) & ~64'd31;
        end else begin
          tiles = 0;
        end
        slot_start[0] = 0;
        for (int t = 0; t < tiles; t++) begin
          slot_start[t+1] = slot_start[t] + ((cap_table != 0) ? longint'(mem_read32(cap_table + 4 * t)) : cap);
        end
        data_low  = stream;
        slot_base = stream + STREAM_HDR_BYTES;
        data_high = slot_base + slot_start[tiles];
      end else begin
        // Decode: directory and tile data, as far as the stream's index and the buffer size allow
        data_low = {24'h0, desc[32*D_COEF_HI+:8], desc[32*D_COEF_LO+:32]};
        data_high = data_low;
        slot_base = 0;
        tiles = mem_read8(stream + 19);
        if (mem_read32(stream) == 32'h4350_4353 && tiles >= 1 && tiles <= MaxTiles) begin
          sum = 16 * tiles;
          for (int t = 0; t < tiles; t++) begin
            sum += mem_read32(stream + STREAM_INDEX_OFFSET + 32 * t + 12);
          end
          if (sum > longint'(desc[32*D_COEF_SIZE+:32])) sum = longint'(desc[32*D_COEF_SIZE+:32]);
          data_high = data_low + sum;
        end
      end
    endfunction

    function bit allows(longint unsigned addr);
      return (addr >= data_low && addr < data_high) ||
          (addr >= record_low && addr < record_low + RECORD_BYTES);
    endfunction

    function bit overlaps(scp_tb_write_region other);
      return (data_low < other.data_high && other.data_low < data_high) ||
          (record_low < other.record_low + RECORD_BYTES &&
           other.record_low < record_low + RECORD_BYTES);
    endfunction

    // Note one written byte, and return 1 when it completes the record
    function bit note(longint unsigned addr, byte unsigned data);
      longint unsigned tile;
      longint unsigned offset;
      if (!decode && cap != 0 && addr >= slot_base && addr < data_high) begin
        tile = (addr - slot_base) / cap;
        if (tile >= tiles) tile = tiles - 1;
        while (tile > 0 && addr - slot_base < slot_start[tile]) tile--;
        while (tile + 1 < tiles && addr - slot_base >= slot_start[tile+1]) tile++;
        offset = addr - slot_base - slot_start[tile];
        if (offset + 1 > slot_end[tile]) slot_end[tile] = offset + 1;
        if (offset < 4) begin
          prefix_seen[tile][offset] = 1'b1;
          prefix[tile][8*offset+:8] = data;
        end
      end
      if (addr >= record_low && addr < record_low + RECORD_BYTES &&
          !record_seen[addr-record_low]) begin
        record_seen[addr-record_low] = 1'b1;
        record_count++;
        if (record_count == RECORD_BYTES && !slots_checked) begin
          slots_checked = 1'b1;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Check that no slot was written past its own length prefix
    function string slot_fault();
      if (decode) return "";
      for (int t = 0; t < tiles; t++) begin
        if (slot_end[t] == 0) continue;
        if (prefix_seen[t] != 4'hF) begin
          return $sformatf("slot %0d at 0x%0h written without its length prefix", t,
                           slot_base + slot_start[t]);
        end
        if (slot_end[t] > 4 + longint'(prefix[t])) begin
          return $sformatf("slot %0d at 0x%0h written to byte %0d, past its length %0d", t,
                           slot_base + slot_start[t], slot_end[t] - 1, prefix[t]);
        end
      end
      return "";
    endfunction
  endclass

  `include "scp_tb_env.svh"

endpackage
