// Packer index and slot proof

module scp_pack_formal #(
`ifdef CAP_TABLE
    localparam int unsigned Lanes   = 2,
`else
    localparam int unsigned Lanes   = 1,
`endif
    localparam int unsigned Entries = 4
) (
    input logic                                      clk_i,
    input scp_pkg::frame_cfg_t                       cfg_i,
    input logic                                      rpt_valid_i,
    input scp_pkg::tile_report_t                     rpt_i,
    input logic                                      finish_valid_i,
    input scp_pkg::pack_finish_t                     finish_i,
    input logic                                      wr_idle_i,
    input logic                                      wr_cmd_ready_i,
    input logic                                      wr_data_ready_i,
    input logic                  [        1:0]       probe_tile_i,
    input logic                  [Entries-1:0][31:0] caps_i,
    input logic                  [  Lanes-1:0]       start_valid_i,
    input scp_pkg::tile_job_t                        start_i,
    input logic                  [  Lanes-1:0]       sub_valid_i,
    input scp_pkg::sub_bytes_t   [  Lanes-1:0]       sub_i,
    input logic                  [  Lanes-1:0]       lane_cmd_ready_i,
    input logic                  [  Lanes-1:0]       lane_data_ready_i,
    input logic                  [  Lanes-1:0]       lane_resp_i
);

  import scp_pkg::*;

  localparam int unsigned DataW = 128;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned HeaderBytes = STREAM_HDR_FIXED_BYTES + SCALING_BYTES +
      INDEX_ENTRY_BYTES * Entries;
  localparam int unsigned RecordBytes = RECORD_HDR_BYTES + RECORD_TILE_BYTES * Entries;
  localparam int unsigned HeaderBeats = HeaderBytes / BeatBytes;
  localparam int unsigned RecordBeats = RecordBytes / BeatBytes;
  localparam int unsigned IndexOffset = STREAM_HDR_FIXED_BYTES + SCALING_BYTES;

  typedef enum logic [1:0] {
    PhCollect,
    PhBody,
    PhRecord,
    PhDone
  } phase_e;

  // Reset for the first two cycles, then never again
  logic [1:0] reset_count = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count != 2'd2) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  assign rst_n = (reset_count == 2'd2);

  logic finish_ready;
  logic done;
  logic [31:0] bytes;
  logic [Lanes:0] cmd_valid;
  wr_cmd_t [Lanes:0] cmd;
  logic [Lanes:0] data_valid;
  logic [Lanes:0][DataW-1:0] data;
  logic [Lanes:0][BeatBytes-1:0] strb;
  logic [Lanes:0] last;
  logic [Lanes-1:0] sub_ready;
  logic [Lanes-1:0] sub_done;
  logic [Lanes-1:0][31:0] sub_len;
  logic [Lanes-1:0] sub_overflow;
  logic [Lanes-1:0] start_valid;
  logic [Lanes-1:0] sub_valid;
  logic [Lanes:0] cmd_ready;
  logic [Lanes:0] data_ready;
  logic [Lanes:0] resp;

  // Tile jobs and lane writes only in the cap table tasks
`ifdef CAP_TABLE
  assign start_valid = start_valid_i;
  assign sub_valid = sub_valid_i;
  assign cmd_ready = {wr_cmd_ready_i, lane_cmd_ready_i};
  assign data_ready = {wr_data_ready_i, lane_data_ready_i};
  assign resp = {1'b0, lane_resp_i};
`else
  assign start_valid = '0;
  assign sub_valid = '0;
  assign cmd_ready = {wr_cmd_ready_i, 1'b0};
  assign data_ready = {wr_data_ready_i, 1'b0};
  assign resp = '0;
`endif

  scp_pack #(
      .NUM_LANES    (Lanes),
      .AXI_DATA_W   (DataW),
      .INDEX_ENTRIES(Entries)
  ) u_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg_i),
      .scale_wr_valid_i(1'b0),
      .scale_wr_i      ('0),
      .start_valid_i   (start_valid),
      .start_i         (start_i),
      .sub_valid_i     (sub_valid),
      .sub_ready_o     (sub_ready),
      .sub_i           (sub_i),
      .sub_done_o      (sub_done),
      .sub_len_o       (sub_len),
      .sub_overflow_o  (sub_overflow),
      .rpt_valid_i     (rpt_valid_i),
      .rpt_i           (rpt_i),
      .finish_valid_i  (finish_valid_i),
      .finish_ready_o  (finish_ready),
      .finish_i        (finish_i),
      .done_o          (done),
      .bytes_o         (bytes),
      .wr_idle_i       (wr_idle_i),
      // Write responses carry no error here, so tile status comes from the reports alone
      .wr_resp_i       (resp),
      .wr_err_i        ('0),
      .wr_cmd_valid_o  (cmd_valid),
      .wr_cmd_ready_i  (cmd_ready),
      .wr_cmd_o        (cmd),
      .wr_data_valid_o (data_valid),
      .wr_data_ready_i (data_ready),
      .wr_data_o       (data),
      .wr_strb_o       (strb),
      .wr_last_o       (last)
  );

  // Track the frame as the scheduler would drive it
  phase_e phase_q;
  logic [Entries-1:0] reported_q;
  logic probe_seen_q;
  tile_report_t probe_rpt_q;
  pack_finish_t finish_q;
  logic [1:0] probe_q;
  frame_cfg_t cfg_q;
  logic finish_pending_q;
  pack_finish_t finish_hold_q;

  logic [4:0] burst_left_q;
  logic [7:0] beat_count_q;
  logic [11:0] cmd_expect_q;
  logic cmd_take;
  logic data_take;
  logic finish_take;
  logic body_done;

  assign cmd_take = cmd_valid[Lanes] && wr_cmd_ready_i;
  assign data_take = data_valid[Lanes] && wr_data_ready_i;
  assign finish_take = finish_valid_i && finish_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= PhCollect;
      reported_q <= '0;
      probe_seen_q <= 1'b0;
      probe_rpt_q <= '0;
      finish_q <= '0;
      probe_q <= probe_tile_i;
      cfg_q <= cfg_i;
      finish_pending_q <= 1'b0;
      finish_hold_q <= '0;
      burst_left_q <= '0;
      beat_count_q <= '0;
      cmd_expect_q <= '0;
    end else begin
      finish_pending_q <= finish_valid_i && !finish_ready;
      finish_hold_q <= finish_i;

      if (rpt_valid_i) begin
        reported_q[rpt_i.tile[1:0]] <= 1'b1;
        if (rpt_i.tile[1:0] == probe_q) begin
          probe_seen_q <= 1'b1;
          probe_rpt_q  <= rpt_i;
        end
      end

      if (cmd_take) begin
        cmd_expect_q <= cmd_expect_q + (12'(cmd[Lanes].beats_m1) + 12'd1) * 12'(BeatBytes);
        burst_left_q <= 5'(cmd[Lanes].beats_m1) + 5'd1;
      end else if (data_take) begin
        burst_left_q <= burst_left_q - 1'b1;
      end

      unique case (phase_q)
        PhCollect: begin
          if (finish_take) begin
            finish_q <= finish_i;
            beat_count_q <= '0;
            cmd_expect_q <= finish_i.setup_failed ? cfg_q.record_base[11:0] :
                (cfg_q.dir == DIR_ENCODE) ? cfg_q.stream_base[11:0] : cfg_q.coef_base[11:0];
            phase_q <= finish_i.setup_failed ? PhRecord : PhBody;
          end
        end
        PhBody: begin
          if (data_take) begin
            beat_count_q <= beat_count_q + 1'b1;
          end
          if (body_done) begin
            phase_q <= PhRecord;
            beat_count_q <= '0;
            cmd_expect_q <= cfg_q.record_base[11:0];
          end
        end
        PhRecord: begin
          if (data_take) begin
            beat_count_q <= beat_count_q + 1'b1;
          end
          if (done) begin
            phase_q <= PhDone;
          end
        end
        default: begin
          phase_q <= PhCollect;
          reported_q <= '0;
          probe_seen_q <= 1'b0;
        end
      endcase
    end
  end

  // Caps and dispatched tiles of the frame
  // A slot runs from slot_start[t] to slot_start[t + 1], both offsets from the stream base. Caps
  // past the tile count are held at zero, so that these sums stop at the last tile.
  logic [Entries-1:0][31:0] caps_q;
  logic [2:0] jobs_q;
  logic [Entries:0][31:0] slot_start;
  logic [35:0] caps_total;

  always_ff @(posedge clk_i) begin
    if (!rst_n || (phase_q == PhDone)) begin
      caps_q <= caps_i;
      jobs_q <= '0;
    end else if (start_valid != '0) begin
      jobs_q <= jobs_q + 1'b1;
    end
  end

  always_comb begin
    slot_start[0] = 32'(HeaderBytes);
    caps_total = '0;
    for (int t = 0; t < Entries; t++) begin
      slot_start[t+1] = slot_start[t] + caps_q[t];
      caps_total = caps_total + 36'(caps_q[t]);
    end
  end

  // Body length in beats
  logic [7:0] body_beats;
  assign body_beats = (cfg_q.dir == DIR_ENCODE) ? 8'(HeaderBeats) :
      8'(((32'(cfg_q.tile_count) * DIR_ENTRY_BYTES) + BeatBytes - 1) >> $clog2(
      BeatBytes
  ));
  assign body_done = data_take && (beat_count_q == body_beats - 1'b1);

  // Commands of a region follow each other from its base. Only address bits [11:0] are
  // compared to keep the adders small, and the packer's own assertion checks the full address in
  // simulation.

  // Expected index entry of the probed tile
  logic probe_live;
  logic [31:0] probe_slot;
  logic [DataW-1:0] entry_low;
  logic [DataW-1:0] entry_high;
  logic [7:0] probe_beat;

  assign probe_live = probe_seen_q && (32'(probe_q) < 32'(cfg_q.tile_count));
`ifdef CAP_TABLE
  assign probe_slot = slot_start[probe_q];
`else
  assign probe_slot = 32'(HeaderBytes) + 32'(probe_q) * finish_q.cap_bytes;
`endif
  assign entry_low = probe_live ? {probe_rpt_q.decoded_bytes, probe_rpt_q.blocks,
                                   probe_rpt_q.bytes, probe_slot} : '0;
  assign entry_high = probe_live ? {64'h0, probe_rpt_q.escaped, 8'h0, probe_rpt_q.status,
                                    2'b0, probe_rpt_q.final_qp, 2'b0, probe_rpt_q.first_qp} : '0;
  assign probe_beat = 8'(IndexOffset / BeatBytes) + 8'(32'(probe_q) * (INDEX_ENTRY_BYTES / BeatBytes));

  // Drive the inputs as the scheduler does
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume (cfg_i == cfg_q);
      assume (probe_tile_i == probe_q);
      assume ((cfg_i.tile_count != '0) && (32'(cfg_i.tile_count) <= Entries));
`ifndef CAP_TABLE
      // Slots of equal caps only, since no job reaches the packer here
      assume (cfg_i.cap_table == '0);
`endif
      assume ((cfg_i.stream_base[4:0] == '0) && (cfg_i.coef_base[4:0] == '0) &&
              (cfg_i.record_base[4:0] == '0));
      assume ((cfg_i.stream_base[39:12] == '0) && (cfg_i.coef_base[39:12] == '0) &&
              (cfg_i.record_base[39:12] == '0) && (finish_i.cap_bytes[31:12] == '0));
      assume (!rpt_valid_i || ((phase_q == PhCollect) && !finish_valid_i && !finish_pending_q &&
                                (32'(rpt_i.tile) < Entries) && !reported_q[rpt_i.tile[1:0]]));
      assume (!finish_valid_i || (phase_q == PhCollect));
      assume (!finish_pending_q || (finish_valid_i && (finish_i == finish_hold_q)));
      assume (!(finish_valid_i && finish_i.setup_failed) || (reported_q == '0));
    end
  end

`ifdef CAP_TABLE
  // Send jobs in tile order with caps that pass setup
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume ((cfg_i.dir == DIR_ENCODE) && (cfg_i.cap_table != '0));
      assume (36'(HeaderBytes) + caps_total <= 36'(cfg_q.budget_bits >> 3));
      assume ((start_valid_i & (start_valid_i - 1'b1)) == '0);
      assume ((start_valid_i == '0) ||
              ((phase_q == PhCollect) && !finish_valid_i &&
               (32'(jobs_q) < 32'(cfg_q.tile_count)) &&
               (32'(start_i.tile) == 32'(jobs_q)) &&
               (start_i.dst_addr == cfg_q.stream_base + addr_t'(slot_start[jobs_q])) &&
               (start_i.dst_bytes == caps_q[jobs_q])));
      assume (!rpt_valid_i || (32'(rpt_i.tile) < 32'(jobs_q)));
      assume (!finish_valid_i || (jobs_q == (finish_i.setup_failed ? 3'd0 : 3'(cfg_q.tile_count))));
      assume ((lane_resp_i & (lane_resp_i - 1'b1)) == '0);
      assume ((lane_resp_i & ~u_pack.owner_valid) == '0);
    end
  end

  // Count of dispatched tiles
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert (32'(jobs_q) <= 32'(cfg_q.tile_count));
      assert (!(phase_q != PhCollect) ||
              (jobs_q == (finish_q.setup_failed ? 3'd0 : 3'(cfg_q.tile_count))));
    end
  end

  for (genvar t = 0; t < Entries; t++) begin : gen_cap
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        if (t < 32'(cfg_q.tile_count)) begin
          assume ((caps_q[t][4:0] == '0) && (caps_q[t] >= 32'd64));
        end else begin
          assume (caps_q[t] == '0);
        end
      end
    end
  end
`endif

  // Relate the harness counters to the packer state
  logic in_body;
  logic in_record;
  logic [3:0] ctl_state;
  logic [4:0] fifo_count;
  logic [8:0] words_out;

  assign ctl_state = 4'(u_pack.u_ctl.state_q);
  assign fifo_count = u_pack.u_ctl.u_burst.fifo_count;
  assign in_body = (phase_q == PhBody) && ((ctl_state == 4'd1) || (ctl_state == 4'd2));
  assign in_record = (phase_q == PhRecord) && ((ctl_state == 4'd3) || (ctl_state == 4'd4));
  assign words_out = 9'(2 * (32'(beat_count_q) + 32'(fifo_count))) +
      9'(u_pack.u_ctl.pack_strb_q != '0) + 9'(u_pack.u_ctl.s2_valid_q);

  logic burst_idle;
  logic gen_done;
  logic [8:0] region_words;
  logic packer_full;

  assign burst_idle = (u_pack.u_ctl.u_burst.pending_q == '0) &&
      !u_pack.u_ctl.u_burst.last_pending_q && !u_pack.u_ctl.u_burst.cmd_valid_q &&
      (u_pack.u_ctl.u_burst.burst_left_q == '0) && (fifo_count == '0) && (burst_left_q == '0);
  assign gen_done = !u_pack.u_ctl.gen_active_q && !u_pack.u_ctl.s2_valid_q;
  assign region_words = (ctl_state >= 4'd3) ? 9'(RecordBytes / 8) :
      9'(32'(body_beats) * (BeatBytes / 8));
  assign packer_full = u_pack.u_ctl.pack_strb_q != '0;

`ifdef CHECK_ORDER
  // Check burst rules, order and completeness
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert (!cmd_valid[Lanes] || (burst_left_q == '0) || data_take);
      assert (!data_valid[Lanes] || (burst_left_q != '0));
      assert (!data_valid[Lanes] || (last[Lanes] == (burst_left_q == 5'd1)));
      assert (!cmd_valid[Lanes] || (5'(cmd[Lanes].addr[7:4]) + 5'(cmd[Lanes].beats_m1) < 5'd16));
      assert (!data_valid[Lanes] || (phase_q == PhBody) || (phase_q == PhRecord));
      assert (!cmd_take || (cmd[Lanes].addr[11:0] == cmd_expect_q));
      assert (!data_take || (phase_q != PhRecord) || (beat_count_q < 8'(RecordBeats)));
      assert (!done || ((phase_q == PhRecord) && (beat_count_q == 8'(RecordBeats))));
    end
  end
`endif

`ifdef CHECK_CONTENT
  // Check the probed tile's index entry and the strobes
  localparam int unsigned IndexWord = IndexOffset / 8;
  localparam int unsigned RptW = $bits(tile_report_t) - TILE_IDX_W;

  logic index_region;
  logic [8:0] words_taken;
  logic [8:0] probe_word;
  logic [8:0] packer_word;
  logic [31:0] entries_taken;
  logic frame_open;

  assign index_region = in_body && (cfg_q.dir == DIR_ENCODE);
  assign words_taken = u_pack.u_ctl.gen_word_q - 9'(u_pack.u_ctl.s2_valid_q);
  assign packer_word = words_taken - 1'b1;
  assign probe_word = 9'(IndexWord) + 9'(32'(probe_q) * 4);
  assign entries_taken = (32'(words_taken) >= IndexWord) ?
      ((32'(words_taken) - IndexWord) >> 2) : 32'd0;
  assign frame_open = (phase_q == PhCollect) || (phase_q == PhBody) || (phase_q == PhRecord);

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert (!(data_take && (phase_q == PhBody) && (cfg_q.dir == DIR_ENCODE) &&
                (beat_count_q == probe_beat)) || (data[Lanes] == entry_low));
      assert (!(data_take && (phase_q == PhBody) && (cfg_q.dir == DIR_ENCODE) &&
                (beat_count_q == probe_beat + 8'd1)) ||
              (data[Lanes] == entry_high));
      assert (!(data_take && (phase_q == PhBody)) || (strb[Lanes] == '1));
    end
  end

  // Invariants on the report store, the word stage, the packer and the beat buffer
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert (!(phase_q != PhCollect) || !u_pack.u_ctl.rpt_valid_q);
      assert (!(frame_open && probe_seen_q) || reported_q[probe_q]);
      assert (u_pack.u_ctl.u_burst.u_beats.wr_ptr_q ==
              u_pack.u_ctl.u_burst.u_beats.rd_ptr_q + 4'(u_pack.u_ctl.u_burst.u_beats.count_q));
      assert (!(phase_q != PhCollect) || (u_pack.u_ctl.finish_q == finish_q));
      assert (!(u_pack.u_ctl.rpt_valid_q && (u_pack.u_ctl.rpt_q.tile[1:0] == probe_q)) ||
              (probe_seen_q && (u_pack.u_ctl.rpt_q == probe_rpt_q)));
      assert (!frame_open ||
              (u_pack.u_ctl.kept_q[probe_q] ==
               (probe_seen_q && !(u_pack.u_ctl.rpt_valid_q &&
                                  (u_pack.u_ctl.rpt_q.tile[1:0] == probe_q)))));
      assert (!(frame_open && u_pack.u_ctl.kept_q[probe_q]) ||
              (u_pack.u_ctl.u_reports.mem_q[probe_q] == probe_rpt_q[RptW-1:0]));
      assert (!(index_region && u_pack.u_ctl.s2_valid_q &&
                (32'(u_pack.u_ctl.s2_word_q) >= IndexWord)) ||
              ((32'(u_pack.u_ctl.s2_tile_q) == ((32'(u_pack.u_ctl.s2_word_q) - IndexWord) >> 2)) &&
               (u_pack.u_ctl.u_reports.rdata_q ==
                u_pack.u_ctl.u_reports.mem_q[u_pack.u_ctl.s2_tile_q])));
`ifdef CAP_TABLE
      assert (!(index_region && (entries_taken <= 32'(cfg_q.tile_count))) ||
              (u_pack.u_ctl.slot_off_q == slot_start[entries_taken[2:0]]));
      assert (!(index_region && (entries_taken <= 32'(cfg_q.tile_count))) ||
              (u_pack.u_ctl.slot_off_q <= (cfg_q.budget_bits >> 3)));
      assert (!(index_region && u_pack.u_ctl.s2_valid_q &&
                (32'(u_pack.u_ctl.s2_word_q) >= IndexWord)) ||
              (u_pack.u_ctl.u_regions.rdata_q ==
               u_pack.u_ctl.u_regions.mem_q[u_pack.u_ctl.s2_tile_q]));
`else
      assert (!index_region || (u_pack.u_ctl.slot_off_q ==
                                32'(HeaderBytes) + entries_taken * finish_q.cap_bytes));
`endif
      assert (!(index_region && u_pack.u_ctl.s2_valid_q &&
                (u_pack.u_ctl.s2_word_q == probe_word + 9'd1)) ||
              (u_pack.u_ctl.word == entry_low[127:64]));
      assert (!(index_region && u_pack.u_ctl.s2_valid_q &&
                (u_pack.u_ctl.s2_word_q == probe_word + 9'd3)) ||
              (u_pack.u_ctl.word == entry_high[127:64]));
      assert (!(index_region && packer_full && (packer_word == probe_word)) ||
              (u_pack.u_ctl.pack_data_q[63:0] == entry_low[63:0]));
      assert (!(index_region && packer_full && (packer_word == probe_word + 9'd2)) ||
              (u_pack.u_ctl.pack_data_q[63:0] == entry_high[63:0]));
    end
  end

`ifdef CAP_TABLE
  // The region store holds the cap of every dispatched tile
  for (genvar t = 0; t < Entries; t++) begin : gen_region
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        assert (!(t < 32'(jobs_q)) || (u_pack.u_ctl.u_regions.mem_q[t] == caps_q[t]));
      end
    end
  end
`endif

  // Strobes and data of the burst former move in lockstep
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert ((u_pack.u_ctl.u_burst.u_strobes.rd_ptr_q == u_pack.u_ctl.u_burst.u_beats.rd_ptr_q) &&
              (u_pack.u_ctl.u_burst.u_strobes.wr_ptr_q == u_pack.u_ctl.u_burst.u_beats.wr_ptr_q) &&
              (u_pack.u_ctl.u_burst.u_strobes.count_q == u_pack.u_ctl.u_burst.u_beats.count_q));
    end
  end

  for (genvar i = 0; i < 16; i++) begin : gen_slot
    logic [3:0] distance;
    logic occupied;
    logic [7:0] beat_number;
    logic [DataW+BeatBytes-1:0] held;

    assign distance = 4'(i) - u_pack.u_ctl.u_burst.u_beats.rd_ptr_q;
    assign occupied = 5'(distance) < u_pack.u_ctl.u_burst.u_beats.count_q;
    assign beat_number = beat_count_q + 8'(distance);
    assign held = {u_pack.u_ctl.u_burst.u_strobes.mem_q[i], u_pack.u_ctl.u_burst.u_beats.mem_q[i]};

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        assert (!((phase_q == PhBody) && occupied) || (held[DataW+:BeatBytes] == '1));
        assert (!(index_region && occupied && (beat_number == probe_beat)) ||
                (held[DataW-1:0] == entry_low));
        assert (!(index_region && occupied && (beat_number == probe_beat + 8'd1)) ||
                (held[DataW-1:0] == entry_high));
      end
    end
  end
`endif

`ifdef CHECK_ORDER
  // Invariants that make the checks above inductive
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assert (!((phase_q == PhCollect) || (phase_q == PhDone)) ||
              ((ctl_state == 4'd0) && !u_pack.u_ctl.done_q && gen_done && burst_idle &&
               !packer_full));
      assert (!(phase_q == PhBody) || (((ctl_state == 4'd1) || (ctl_state == 4'd2)) &&
                                       !finish_q.setup_failed));
      assert (!(phase_q == PhBody) ||
              (32'(u_pack.u_ctl.region_q) == ((cfg_q.dir == DIR_ENCODE) ? 0 : 1)));
      assert (!(phase_q == PhRecord) ||
              ((ctl_state >= 4'd2) && (ctl_state <= 4'd5)) ||
              ((ctl_state == 4'd0) && u_pack.u_ctl.done_q));
      assert (!((phase_q == PhRecord) && (ctl_state == 4'd2)) ||
              (gen_done && burst_idle && !packer_full && (beat_count_q == '0)));
      assert (!((phase_q == PhRecord) && ((ctl_state == 4'd5) || (ctl_state == 4'd0))) ||
              (gen_done && burst_idle && !packer_full &&
               (beat_count_q == 8'(RecordBeats))));
      assert (!((phase_q == PhRecord) && (ctl_state >= 4'd3) && (ctl_state <= 4'd4)) ||
              (32'(u_pack.u_ctl.region_q) == 2));
      assert (!((ctl_state == 4'd2) || (ctl_state == 4'd4)) || gen_done);
      assert (!(in_body || in_record) || (u_pack.u_ctl.gen_last_q == 9'(region_words - 1'b1)));
      assert (!(in_body || in_record) || (u_pack.u_ctl.gen_word_q <= region_words));
      assert (!(in_body || in_record) || u_pack.u_ctl.gen_active_q ||
              (u_pack.u_ctl.gen_word_q == region_words));
      assert (!(in_body || in_record) || (9'(u_pack.u_ctl.gen_word_q) == words_out));
      assert (!(in_body || in_record) ||
              (packer_full == u_pack.u_ctl.gen_word_q[0] ^ u_pack.u_ctl.s2_valid_q));
      assert (!packer_full || (u_pack.u_ctl.pack_strb_q == 16'h00ff));
      assert (!(in_body || in_record) ||
              (u_pack.u_ctl.u_burst.next_addr_q[11:0] == cmd_expect_q +
               (u_pack.u_ctl.u_burst.cmd_valid_q ?
                (12'(u_pack.u_ctl.u_burst.cmd_q.beats_m1) + 12'd1) * 12'(BeatBytes) : 12'd0)));
      assert (!u_pack.u_ctl.u_burst.cmd_valid_q ||
              (u_pack.u_ctl.u_burst.cmd_q.addr[11:0] == cmd_expect_q));
      assert (!u_pack.u_ctl.s2_valid_q ||
              ((u_pack.u_ctl.s2_word_q + 1'b1 == u_pack.u_ctl.gen_word_q) &&
               (u_pack.u_ctl.s2_last_q == (u_pack.u_ctl.s2_word_q == u_pack.u_ctl.gen_last_q))));
      assert (u_pack.u_ctl.u_burst.cmd_valid_q ?
              ((burst_left_q == '0) && (u_pack.u_ctl.u_burst.burst_left_q ==
                                        5'(u_pack.u_ctl.u_burst.cmd_q.beats_m1) + 5'd1)) :
              (u_pack.u_ctl.u_burst.burst_left_q == burst_left_q));
      assert (32'(fifo_count) == 32'(u_pack.u_ctl.u_burst.pending_q) +
              32'(u_pack.u_ctl.u_burst.burst_left_q));
      assert (fifo_count <= 5'd16);
      assert (!((phase_q == PhRecord) && (ctl_state == 4'd2)) ||
              (cmd_expect_q == cfg_q.record_base[11:0]));
      assert (!(u_pack.u_ctl.s2_valid_q && u_pack.u_ctl.s2_last_q) || !u_pack.u_ctl.gen_active_q);
      assert (!((in_body || in_record) && u_pack.u_ctl.gen_active_q) ||
              (u_pack.u_ctl.gen_word_q <= u_pack.u_ctl.gen_last_q));
      assert (!u_pack.u_ctl.u_burst.last_pending_q ||
              ((u_pack.u_ctl.u_burst.pending_q != '0) && gen_done));
      assert (!(in_body || in_record) || !gen_done || packer_full ||
              (u_pack.u_ctl.u_burst.pending_q == '0) || u_pack.u_ctl.u_burst.last_pending_q);
      assert (!(phase_q == PhBody) || (beat_count_q < body_beats));
      assert (!(phase_q == PhRecord) || (beat_count_q <= 8'(RecordBeats)));
      assert (reset_count == 2'd2);
    end
  end
`endif

`ifdef CHECK_SLOTS
  // Lane 0 is checked while lane 1 takes any share of the jobs. The lanes are copies of one
  // module, so the proof of lane 0 holds for lane 1, and the second lane is left out of the model.
  logic lane_busy;
  logic [1:0] lane_tile;

  // A lane takes a job only when it is free, and the frame ends only after every lane
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume (!(start_valid_i[0] && lane_busy));
      assume (!finish_valid_i || !lane_busy);
    end
  end

  scp_pack_lane_formal #(
      .Entries  (Entries),
      .BeatBytes(BeatBytes)
  ) u_lane_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .stream_base_i     (cfg_q.stream_base),
      .budget_bits_i     (cfg_q.budget_bits),
      .tile_count_i      (cfg_q.tile_count),
      .collect_i         (phase_q == PhCollect),
      .jobs_i            (jobs_q),
      .caps_i            (caps_q),
      .slot_start_i      (slot_start),
      .start_valid_i     (start_valid[0]),
      .start_i           (start_i),
      .sub_done_i        (sub_done[0]),
      .sub_len_i         (sub_len[0]),
      .cmd_valid_i       (cmd_valid[0]),
      .cmd_ready_i       (lane_cmd_ready_i[0]),
      .cmd_i             (cmd[0]),
      .data_valid_i      (data_valid[0]),
      .data_ready_i      (lane_data_ready_i[0]),
      .last_i            (last[0]),
      .state_i           (3'(u_pack.gen_lane[0].u_lane_writer.state_q)),
      .slot_addr_i       (u_pack.gen_lane[0].u_lane_writer.slot_addr_q),
      .beats_left_i      (u_pack.gen_lane[0].u_lane_writer.beats_left_q),
      .full_i            (u_pack.gen_lane[0].u_lane_writer.full_q),
      .len_i             (u_pack.gen_lane[0].u_lane_writer.len_q),
      .fill_i            (u_pack.gen_lane[0].u_lane_writer.fill_q),
      .beat_strb_i       (u_pack.gen_lane[0].u_lane_writer.beat_strb_q),
      .pending_i         (u_pack.gen_lane[0].u_lane_writer.u_burst.pending_q),
      .last_pending_i    (u_pack.gen_lane[0].u_lane_writer.u_burst.last_pending_q),
      .burst_left_i      (u_pack.gen_lane[0].u_lane_writer.u_burst.burst_left_q),
      .former_cmd_valid_i(u_pack.gen_lane[0].u_lane_writer.u_burst.cmd_valid_q),
      .former_cmd_i      (u_pack.gen_lane[0].u_lane_writer.u_burst.cmd_q),
      .next_addr_i       (u_pack.gen_lane[0].u_lane_writer.u_burst.next_addr_q),
      .fifo_count_i      (u_pack.gen_lane[0].u_lane_writer.u_burst.fifo_count),
      .busy_o            (lane_busy),
      .tile_o            (lane_tile)
  );
`endif

  // Reach the end of an encode frame with a live probed entry
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (done && (cfg_q.dir == DIR_ENCODE) && !finish_q.setup_failed && probe_live);
    end
  end

`ifdef CHECK_SLOTS
  // Reach a second slot that differs from the first, written by lane 0 and indexed
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (sub_done[0] && (lane_tile == 2'd1) && (sub_len[0] != '0) && (caps_q[0] != caps_q[1]));
      cover (done && !finish_q.setup_failed && probe_live && (probe_q == 2'd1) &&
             (caps_q[0] != caps_q[1]));
    end
  end
`endif

endmodule
