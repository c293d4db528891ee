// Frame header, index, directory and record writer

module scp_pack_ctl #(
    parameter int unsigned AXI_DATA_W = 256,
    parameter int unsigned INDEX_ENTRIES = scp_pkg::MAX_TILES,
    localparam int unsigned BeatBytes = AXI_DATA_W / 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Only some frame parameters and job fields go into the header and directory
    /* verilator lint_off UNUSEDSIGNAL */
    input  scp_pkg::frame_cfg_t                    cfg_i,
    input  logic                                   scale_wr_valid_i,
    input  scp_pkg::scale_wr_t                     scale_wr_i,
    input  logic                                   start_valid_i,
    input  scp_pkg::tile_job_t                     start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   rpt_valid_i,
    input  scp_pkg::tile_report_t                  rpt_i,
    input  logic                                   finish_valid_i,
    output logic                                   finish_ready_o,
    input  scp_pkg::pack_finish_t                  finish_i,
    output logic                                   done_o,
    output logic                  [          31:0] bytes_o,
    input  logic                                   wr_idle_i,
    input  logic                                   werr_valid_i,
    input  scp_pkg::tile_idx_t                     werr_tile_i,
    input  logic                                   own_werr_i,
    output logic                                   wr_cmd_valid_o,
    input  logic                                   wr_cmd_ready_i,
    output scp_pkg::wr_cmd_t                       wr_cmd_o,
    output logic                                   wr_data_valid_o,
    input  logic                                   wr_data_ready_i,
    output logic                  [AXI_DATA_W-1:0] wr_data_o,
    output logic                  [ BeatBytes-1:0] wr_strb_o,
    output logic                                   wr_last_o
);

  `include "scp_assert.svh"

  import scp_pkg::*;

  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordsPerBeat = BeatBytes / WordBytes;
  localparam int unsigned SlotW = $clog2(WordsPerBeat);
  localparam int unsigned TileW = $clog2(INDEX_ENTRIES);
  localparam int unsigned HeaderBytes = STREAM_HDR_FIXED_BYTES + SCALING_BYTES +
      INDEX_ENTRY_BYTES * INDEX_ENTRIES;
  localparam int unsigned RecordBytes = RECORD_HDR_BYTES + RECORD_TILE_BYTES * INDEX_ENTRIES;
  localparam int unsigned HeaderWords = HeaderBytes / WordBytes;
  localparam int unsigned RecordWords = RecordBytes / WordBytes;
  localparam int unsigned FixedWords = STREAM_HDR_FIXED_BYTES / WordBytes;
  localparam int unsigned IndexWord = (STREAM_HDR_FIXED_BYTES + SCALING_BYTES) / WordBytes;
  localparam int unsigned RecordHdrWords = RECORD_HDR_BYTES / WordBytes;
  localparam int unsigned ScaleRows = SCALING_BYTES / WordBytes;
  localparam int unsigned WordW = $clog2(HeaderWords);
  localparam int unsigned RptW = $bits(tile_report_t) - TILE_IDX_W;

  typedef enum logic [2:0] {
    StIdle,
    StBody,
    StBodyWait,
    StRecord,
    StRecordWait,
    StDone
  } state_e;

  typedef enum logic [1:0] {
    RegHeader,
    RegDir,
    RegRecord
  } region_e;

  state_e state_q, state_d;
  pack_finish_t finish_q;
  logic [31:0] total_q;
  logic [31:0] sum_q;
  logic [31:0] escaped_q;
  logic [INDEX_ENTRIES-1:0] kept_q;
  logic [INDEX_ENTRIES-1:0] seen_q;
  logic [INDEX_ENTRIES-1:0] werr_q;
  tile_status_t entry_status;
  logic [ScaleRows-1:0][63:0] scale_q;
  logic done_q;

  logic rpt_valid_q;
  tile_report_t rpt_q;
  logic [31:0] rpt_sum_bytes_q;
  logic frame_clear;

  logic finish_take;
  logic region_start;
  region_e region_next;
  addr_t region_addr;
  logic [WordW-1:0] region_last_word;

  region_e region_q;
  logic gen_active_q;
  logic [WordW-1:0] gen_word_q;
  logic [WordW-1:0] gen_last_q;
  logic [TileW-1:0] gen_tile;
  logic gen_step;
  logic s2_valid_q;
  logic [WordW-1:0] s2_word_q;
  logic [TileW-1:0] s2_tile_q;
  logic s2_last_q;
  logic s2_take;
  logic s2_closes;
  logic [SlotW-1:0] s2_slot;
  logic [AXI_DATA_W-1:0] pack_data_q;
  logic [BeatBytes-1:0] pack_strb_q;
  logic [31:0] slot_off_q;
  logic [31:0] slot_step;
  logic lossless;
  logic ts_syntax;
  logic [15:0] version;
  logic [7:0] rice_byte;
  logic [31:0] dir_off_q;
  logic body_werr_q;
  frame_status_t record_status;

  // The tile field is implied by the read address
  /* verilator lint_off UNUSEDSIGNAL */
  tile_report_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RptW-1:0] entry_bits;
  logic [31:0] region_bytes;
  logic entry_live;
  logic [63:0] word;
  logic [31:0] tile_region;

  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [BeatBytes-1:0] beat_strb;
  logic addr_free;
  logic burst_idle;

  // Register each report before it is stored and summed
  // The bytes that the report adds to the frame are formed here, so that the sum takes a
  // two-input add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= 1'b0;
      rpt_q <= '0;
      rpt_sum_bytes_q <= '0;
    end else begin
      rpt_valid_q <= rpt_valid_i;
      if (rpt_valid_i) begin
        rpt_q <= rpt_i;
        if (cfg_i.dir == DIR_ENCODE) begin
          rpt_sum_bytes_q <= rpt_i.bytes + 32'(SLOT_PREFIX_BYTES);
        end else begin
          rpt_sum_bytes_q <= rpt_i.decoded_bytes;
        end
      end
    end
  end

  // Keep reports, and by tile the decoder regions or the encoder caps
  scp_ram_1r1w #(
      .DEPTH(INDEX_ENTRIES),
      .WIDTH(RptW)
  ) u_reports (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rpt_valid_q),
      .waddr_i(rpt_q.tile[TileW-1:0]),
      .wdata_i(rpt_q[RptW-1:0]),
      .re_i   (gen_step),
      .raddr_i(gen_tile),
      .rdata_o(entry_bits)
  );

  scp_ram_1r1w #(
      .DEPTH(INDEX_ENTRIES),
      .WIDTH(32)
  ) u_regions (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (start_valid_i),
      .waddr_i(start_i.tile[TileW-1:0]),
      .wdata_i(start_i.dst_bytes),
      .re_i   (gen_step),
      .raddr_i(gen_tile),
      .rdata_o(region_bytes)
  );

  assign frame_clear = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
      seen_q <= '0;
      werr_q <= '0;
      sum_q <= '0;
      escaped_q <= '0;
    end else if (frame_clear) begin
      kept_q <= '0;
      seen_q <= '0;
      werr_q <= '0;
      sum_q <= '0;
      escaped_q <= '0;
    end else begin
      if (werr_valid_i) begin
        werr_q[werr_tile_i[TileW-1:0]] <= 1'b1;
      end
      if (rpt_valid_q) begin
        kept_q[rpt_q.tile[TileW-1:0]] <= 1'b1;
        escaped_q <= escaped_q + rpt_q.escaped;
        sum_q <= sum_q + rpt_sum_bytes_q;
      end
      if (start_valid_i && (cfg_i.dir == DIR_DECODE)) begin
        seen_q[start_i.tile[TileW-1:0]] <= 1'b1;
      end
    end
  end

  // Snoop the scaling matrices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q <= '0;
    end else if (scale_wr_valid_i && (scale_wr_i.comp != COMP_XX)) begin
      scale_q[{scale_wr_i.comp, scale_wr_i.row}] <= scale_wr_i.weights;
    end
  end

  // Take the finish only after the last report is stored
  assign finish_ready_o = (state_q == StIdle) && !rpt_valid_q && !rpt_valid_i;
  assign finish_take = finish_valid_i && finish_ready_o;

  // Sequence the regions of a frame
  always_comb begin
    state_d = state_q;
    region_start = 1'b0;
    region_next = RegRecord;
    region_addr = cfg_i.record_base;
    region_last_word = WordW'(RecordWords - 1);

    unique case (state_q)
      StIdle: begin
        if (finish_take) begin
          region_start = 1'b1;
          if (finish_i.setup_failed) begin
            state_d = StRecord;
          end else if (cfg_i.dir == DIR_ENCODE) begin
            state_d = StBody;
            region_next = RegHeader;
            region_addr = cfg_i.stream_base;
            region_last_word = WordW'(HeaderWords - 1);
          end else begin
            state_d = StBody;
            region_next = RegDir;
            region_addr = cfg_i.coef_base;
            region_last_word = WordW'({cfg_i.tile_count, 1'b0} - 1'b1);
          end
        end
      end

      StBody: begin
        if (!gen_active_q && !s2_valid_q) begin
          state_d = StBodyWait;
        end
      end

      StBodyWait: begin
        if (burst_idle && wr_idle_i) begin
          state_d = StRecord;
          region_start = 1'b1;
        end
      end

      StRecord: begin
        if (!gen_active_q && !s2_valid_q) begin
          state_d = StRecordWait;
        end
      end

      StRecordWait: begin
        if (burst_idle && wr_idle_i) begin
          state_d = StDone;
        end
      end

      StDone: begin
        state_d = StIdle;
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      finish_q <= '0;
      total_q  <= '0;
      done_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= (state_q == StDone);
      if (finish_take) begin
        finish_q <= finish_i;
        if (finish_i.setup_failed) begin
          total_q <= '0;
        end else if (cfg_i.dir == DIR_ENCODE) begin
          total_q <= sum_q + 32'(HeaderBytes);
        end else begin
          total_q <= sum_q + (32'(cfg_i.tile_count) << 4);
        end
      end
    end
  end

  assign done_o  = done_q;
  assign bytes_o = total_q;

  // Collect write errors of the header or directory
  // The scheduler hands over the frame status before these writes start, so the record's status
  // takes their errors from here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      body_werr_q <= 1'b0;
    end else if (finish_take) begin
      body_werr_q <= 1'b0;
    end else if (own_werr_i && ((state_q == StBody) || (state_q == StBodyWait))) begin
      body_werr_q <= 1'b1;
    end
  end

  assign record_status = finish_q.status | (frame_status_t'(body_werr_q) << FS_WRITE_ERR);

  // Map a word to the tile whose report it reads
  always_comb begin
    unique case (region_q)
      RegHeader: gen_tile = TileW'((gen_word_q - WordW'(IndexWord)) >> 2);
      RegDir:    gen_tile = TileW'(gen_word_q >> 1);
      default:   gen_tile = TileW'(gen_word_q - WordW'(RecordHdrWords));
    endcase
  end

  // Step the word generator
  assign gen_step = gen_active_q && (!s2_valid_q || s2_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q <= RegRecord;
      gen_active_q <= 1'b0;
      gen_word_q <= '0;
      gen_last_q <= '0;
      s2_valid_q <= 1'b0;
      s2_word_q <= '0;
      s2_tile_q <= '0;
      s2_last_q <= 1'b0;
    end else begin
      if (region_start) begin
        region_q <= region_next;
        gen_active_q <= 1'b1;
        gen_word_q <= '0;
        gen_last_q <= region_last_word;
      end else if (gen_step) begin
        gen_word_q <= gen_word_q + 1'b1;
        if (gen_word_q == gen_last_q) begin
          gen_active_q <= 1'b0;
        end
      end
      if (gen_step) begin
        s2_valid_q <= 1'b1;
        s2_word_q  <= gen_word_q;
        s2_tile_q  <= gen_tile;
        s2_last_q  <= (gen_word_q == gen_last_q);
      end else if (s2_take) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  // Header version and the bytes of the transform-skip syntax and Rice parameter
  assign lossless = (cfg_i.quant == QUANT_LOSSLESS);
  assign ts_syntax = cfg_i.ts_en || lossless;
  assign version = lossless ? STREAM_VERSION_LOSSLESS :
      cfg_i.ts_en ? STREAM_VERSION_TS : STREAM_VERSION;
  assign rice_byte = lossless ? 8'(cfg_i.rice) : 8'h0;

  // Form the word
  // A decoder tile's data offset uses its job's region when the dispatch was seen, else the bytes
  // it wrote, which differ only after a decode error.
  assign entry = tile_report_t'({TILE_IDX_W'(0), entry_bits});
  assign entry_live = kept_q[s2_tile_q] && !finish_q.setup_failed &&
      ((TILE_CNT_W + 1)'(s2_tile_q) < (TILE_CNT_W + 1)'(cfg_i.tile_count));
  assign tile_region = seen_q[s2_tile_q] ? region_bytes : entry.decoded_bytes;
  assign entry_status = entry.status | (tile_status_t'(werr_q[s2_tile_q]) << TS_WRITE_ERR);

  always_comb begin
    word = '0;
    unique case (region_q)
      RegHeader: begin
        if (32'(s2_word_q) < FixedWords) begin
          unique case (s2_word_q[2:0])
            3'd0: word = {16'(HeaderBytes), version, STREAM_MAGIC};
            3'd1:
            word = {
              8'(cfg_i.scaling_en),
              8'(cfg_i.quant),
              8'(cfg_i.bit_depth),
              8'(cfg_i.chroma),
              cfg_i.height,
              cfg_i.width
            };
            3'd2:
            word = {
              cfg_i.table_id,
              8'(cfg_i.tile_count),
              cfg_i.tile_rows,
              cfg_i.tile_cols,
              8'(cfg_i.init_qp)
            };
            3'd3: word = {finish_q.cap_bytes, cfg_i.budget_bits};
            3'd4: word = {16'h0, rice_byte, 7'h0, ts_syntax, total_q};
            default: word = '0;
          endcase
        end else if (32'(s2_word_q) < IndexWord) begin
          // Select the row by compare, so that no index can pass the last row
          for (int row = 0; row < ScaleRows; row++) begin
            if (s2_word_q == WordW'(FixedWords + row)) begin
              word = scale_q[row];
            end
          end
        end else if (entry_live) begin
          unique case (s2_word_q[1:0])
            2'd0: word = {entry.bytes, slot_off_q};
            2'd1: word = {entry.decoded_bytes, entry.blocks};
            2'd2:
            word = {entry.escaped, 8'h0, entry_status, 2'b0, entry.final_qp, 2'b0, entry.first_qp};
            default: word = '0;
          endcase
        end
      end

      RegDir: begin
        if (entry_live) begin
          if (s2_word_q[0]) begin
            word = {entry.coef_count, entry.blocks};
          end else begin
            word = {entry.decoded_bytes, dir_off_q};
          end
        end else if (!s2_word_q[0]) begin
          word = {32'h0, dir_off_q};
        end
      end

      default: begin
        if (32'(s2_word_q) == 0) begin
          word = {total_q, 16'h0, record_status};
        end else if (32'(s2_word_q) == 1) begin
          word = {
            8'h0,
            7'h0,
            cfg_i.dir,
            5'h0,
            cfg_i.desc_index,
            finish_q.setup_failed ? 8'h0 : 8'(cfg_i.tile_count),
            escaped_q
          };
        end else if ((32'(s2_word_q) >= RecordHdrWords) && entry_live) begin
          word = {
            16'h0,
            entry_status,
            2'b0,
            entry.final_qp,
            (cfg_i.dir == DIR_ENCODE) ? entry.bytes : entry.decoded_bytes
          };
        end
      end
    endcase
  end

  // Advance slot and data offsets per entry
  // A cap table gives each slot its own length, which the job of the tile carried.
  assign slot_step = (cfg_i.cap_table != '0) ? region_bytes : finish_q.cap_bytes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_off_q <= '0;
      dir_off_q  <= '0;
    end else if (region_start) begin
      slot_off_q <= 32'(HeaderBytes);
      dir_off_q  <= 32'(cfg_i.tile_count) << 4;
    end else if (s2_take) begin
      if ((region_q == RegHeader) && (32'(s2_word_q) >= IndexWord) && (s2_word_q[1:0] == 2'd3))
      begin
        slot_off_q <= slot_off_q + slot_step;
      end
      if ((region_q == RegDir) && s2_word_q[0]) begin
        dir_off_q <= dir_off_q + ((kept_q[s2_tile_q] || seen_q[s2_tile_q]) ? tile_region : 32'h0);
      end
    end
  end

  // Pack words into beats
  assign s2_slot = s2_word_q[SlotW-1:0];
  assign s2_closes = (s2_slot == SlotW'(WordsPerBeat - 1)) || s2_last_q;
  assign s2_take = s2_valid_q && (!s2_closes || beat_ready);
  assign beat_valid = s2_valid_q && s2_closes;

  always_comb begin
    beat_data = pack_data_q;
    beat_strb = pack_strb_q;
    beat_data[64*s2_slot+:64] = word;
    beat_strb[8*s2_slot+:8] = 8'hff;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_data_q <= '0;
      pack_strb_q <= '0;
    end else if (s2_take) begin
      if (s2_closes) begin
        pack_data_q <= '0;
        pack_strb_q <= '0;
      end else begin
        pack_data_q <= beat_data;
        pack_strb_q <= beat_strb;
      end
    end
  end

  scp_pack_burst #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_burst (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .addr_load_i    (region_start),
      .addr_i         (region_addr),
      .addr_free_o    (addr_free),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_data_i    (beat_data),
      .beat_strb_i    (beat_strb),
      .beat_last_i    (s2_last_q),
      .close_i        (1'b0),
      .idle_o         (burst_idle),
      .wr_cmd_valid_o (wr_cmd_valid_o),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (wr_cmd_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_strb_o      (wr_strb_o),
      .wr_last_o      (wr_last_o)
  );

`ifndef SYNTHESIS
  // Track the address of every beat handed to the DMA
  addr_t obs_burst_addr_q;
  addr_t obs_expect_q;
  addr_t obs_end_q;
  logic  obs_data_take;

  assign obs_data_take = wr_data_valid_o && wr_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_burst_addr_q <= '0;
      obs_expect_q <= '0;
      obs_end_q <= '0;
    end else begin
      if (region_start) begin
        obs_expect_q <= region_addr;
        obs_end_q <= region_addr + ((addr_t'(region_last_word) + addr_t'(1)) * addr_t'(WordBytes) +
            (addr_t'(BeatBytes) - addr_t'(1)) & ~(addr_t'(BeatBytes) - addr_t'(1)));
      end else if (obs_data_take) begin
        obs_expect_q <= obs_expect_q + addr_t'(BeatBytes);
      end
      if (wr_cmd_valid_o && wr_cmd_ready_i) begin
        obs_burst_addr_q <= wr_cmd_o.addr;
      end else if (obs_data_take) begin
        obs_burst_addr_q <= obs_burst_addr_q + addr_t'(BeatBytes);
      end
    end
  end

  // Check beat order and region length
  `SCP_ASSERT(beat_in_order, obs_data_take |-> (obs_burst_addr_q == obs_expect_q))
  `SCP_ASSERT(
      region_complete,
      ((state_q == StBodyWait) || (state_q == StRecordWait)) && burst_idle |-> (obs_expect_q == obs_end_q))
  `SCP_ASSERT(
      index_in_tile_order,
      s2_take && (region_q == RegHeader) && (32'(s2_word_q) >= IndexWord) |-> (32'(s2_tile_q) == ((32'(s2_word_q) - IndexWord) >> 2)))

  // Follow the write errors of this port in a frame
  logic obs_own_err_q;
  logic obs_record_head;
  frame_status_t obs_record_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_own_err_q <= 1'b0;
    end else if (finish_take) begin
      obs_own_err_q <= 1'b0;
    end else if (own_werr_i) begin
      obs_own_err_q <= 1'b1;
    end
  end

  // The record's first beat leaves before any response of the record, so every error seen by
  // then belongs to the header or directory
  assign obs_record_head = obs_data_take && (region_q == RegRecord) &&
      (obs_expect_q == cfg_i.record_base);
  assign obs_record_status = wr_data_o[$bits(frame_status_t)-1:0];

  // Check the frame status at the head of the record
  `SCP_ASSERT(record_has_body_write_error,
              obs_record_head && obs_own_err_q |-> obs_record_status[FS_WRITE_ERR])
  `SCP_ASSERT(
      record_status_from_finish,
      obs_record_head |-> (obs_record_status == (finish_q.status | (frame_status_t'(obs_own_err_q) << FS_WRITE_ERR))))
  `SCP_ASSERT(own_error_in_frame, own_werr_i |-> (state_q != StIdle) && (state_q != StDone))
  `SCP_COVER(record_body_write_error, obs_record_head && obs_own_err_q)

  // Follow the jobs and reports of an encode frame
  logic obs_enc_start;
  logic [TILE_CNT_W-1:0] obs_jobs_q;
  logic [31:0] obs_cap_sum_q;
  logic [INDEX_ENTRIES-1:0][31:0] obs_slot_q;
  logic [INDEX_ENTRIES-1:0][31:0] obs_bytes_q;
  logic obs_offset_word;

  assign obs_enc_start = start_valid_i && (cfg_i.dir == DIR_ENCODE);
  assign obs_offset_word = s2_take && (region_q == RegHeader) && (32'(s2_word_q) >= IndexWord) &&
      (s2_word_q[1:0] == 2'd0) && entry_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_jobs_q <= '0;
      obs_cap_sum_q <= '0;
    end else if (frame_clear) begin
      obs_jobs_q <= '0;
      obs_cap_sum_q <= '0;
    end else if (obs_enc_start) begin
      obs_jobs_q <= obs_jobs_q + 1'b1;
      obs_cap_sum_q <= obs_cap_sum_q + start_i.dst_bytes;
    end
  end

  always_ff @(posedge clk_i) begin
    if (obs_enc_start) begin
      obs_slot_q[start_i.tile[TileW-1:0]] <= 32'(start_i.dst_addr - cfg_i.stream_base);
    end
    if (rpt_valid_q) begin
      obs_bytes_q[rpt_q.tile[TileW-1:0]] <= rpt_q.bytes;
    end
  end

  // Check that slots follow each other in tile order from the header, each at the sum of the caps
  // before it, that the last ends inside the budget and that the index points at them
  `SCP_ASSERT(job_in_tile_order, obs_enc_start |-> (TILE_CNT_W'(start_i.tile) == obs_jobs_q))
  `SCP_ASSERT(
      slot_at_cap_sum,
      obs_enc_start |-> (start_i.dst_addr == cfg_i.stream_base + addr_t'(HeaderBytes) + addr_t'(obs_cap_sum_q)))
  `SCP_ASSERT(
      slot_in_budget,
      obs_enc_start |-> (33'(HeaderBytes) + 33'(obs_cap_sum_q) + 33'(start_i.dst_bytes) <= 33'(cfg_i.budget_bits >> 3)))
  `SCP_ASSERT(
      every_tile_started,
      finish_take && !finish_i.setup_failed && (cfg_i.dir == DIR_ENCODE) |-> (obs_jobs_q == cfg_i.tile_count))
  `SCP_ASSERT(index_entry_at_slot,
              obs_offset_word |-> (word == {obs_bytes_q[s2_tile_q], obs_slot_q[s2_tile_q]}))
`endif

  `SCP_ASSERT(start_region_free, region_start |-> addr_free)
  `SCP_ASSERT(
      tiles_on_success,
      finish_take && !finish_i.setup_failed |-> (cfg_i.tile_count != '0) && (32'(cfg_i.tile_count) <= INDEX_ENTRIES))
  `SCP_ASSERT(no_report_in_flight, (state_q != StIdle) |-> !rpt_valid_i)
  `SCP_ASSERT(report_tile_in_range, rpt_valid_i |-> (32'(rpt_i.tile) < INDEX_ENTRIES))
  `SCP_ASSERT(report_once, rpt_valid_q |-> !kept_q[rpt_q.tile[TileW-1:0]])
  `SCP_ASSERT(
      report_bytes_summed,
      rpt_valid_q |-> (rpt_sum_bytes_q == ((cfg_i.dir == DIR_ENCODE) ? rpt_q.bytes + 32'(SLOT_PREFIX_BYTES) : rpt_q.decoded_bytes)))
  `SCP_ASSERT_HANDSHAKE(finish_hs, finish_valid_i, finish_ready_o, finish_i)
  `SCP_COVER(setup_failed_record, finish_take && finish_i.setup_failed)
  `SCP_COVER(decode_directory, finish_take && (cfg_i.dir == DIR_DECODE))

endmodule
