// Cover points at the block's ports and frame interfaces

module scp_tb_cover_top
  import scp_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          rst_n_i,
    input logic                          sched_idle_i,
    input logic                          frame_start_i,
    input frame_cfg_t                    frame_cfg_i,
    input logic                          frame_done_i,
    input frame_status_t                 frame_status_i,
    input check_e                        check_code_i,
    input frame_cfg_t                    lane_cfg_i,
    input logic          [NUM_LANES-1:0] enc_job_valid_i,
    input logic          [NUM_LANES-1:0] enc_job_ready_i,
    input logic          [NUM_LANES-1:0] dec_job_valid_i,
    input logic          [NUM_LANES-1:0] dec_job_ready_i,
    input logic          [NUM_LANES-1:0] enc_rpt_valid_i,
    input logic          [NUM_LANES-1:0] enc_rpt_ready_i,
    input tile_report_t  [NUM_LANES-1:0] enc_rpt_i,
    input logic          [NUM_LANES-1:0] dec_rpt_valid_i,
    input logic          [NUM_LANES-1:0] dec_rpt_ready_i,
    input tile_report_t  [NUM_LANES-1:0] dec_rpt_i,
    input logic                          tbl_beat_valid_i,
    input logic                          apb_psel_i,
    input logic                          apb_penable_i,
    input logic                          apb_pwrite_i,
    input logic                          apb_pready_i,
    input logic                          apb_pslverr_i,
    input logic                          irq_i,
    input logic                          axi_arvalid_i,
    input logic                          axi_arready_i,
    input logic          [ AXI_ID_W-1:0] axi_arid_i,
    input logic                          axi_rvalid_i,
    input logic                          axi_rready_i,
    input logic          [ AXI_ID_W-1:0] axi_rid_i,
    input logic          [          1:0] axi_rresp_i,
    input logic                          axi_rlast_i,
    input logic                          axi_awvalid_i,
    input logic                          axi_awready_i,
    input logic                          axi_wvalid_i,
    input logic                          axi_wready_i,
    input logic                          axi_wlast_i,
    input logic                          axi_bvalid_i,
    input logic                          axi_bready_i,
    input logic          [          1:0] axi_bresp_i
);

  localparam int unsigned MaxReads = 16;

  // Frame parameters at the descriptor's start
  covergroup encode_frame_cg;
    chroma: coverpoint frame_cfg_i.chroma {
      bins c400 = {CHROMA_400};
      bins c420 = {CHROMA_420};
      bins c422 = {CHROMA_422};
      bins c444 = {CHROMA_444};
    }
    bit_depth: coverpoint frame_cfg_i.bit_depth {
      bins d8 = {8};
      bins d10 = {10};
      bins d12 = {12};
      bins d16 = {16};
      bins other = {9, 11, 13, 14, 15};
    }
    quantizer: coverpoint frame_cfg_i.quant {
      bins uniform = {QUANT_UNIFORM}; bins sign_hiding = {QUANT_SDH}; bins tcq = {QUANT_TCQ};
    }
    init_qp: coverpoint frame_cfg_i.init_qp {
      bins qp0 = {0};
      bins low = {[1 : 20]};
      bins middle = {[21 : 42]};
      bins high = {[43 : 62]};
      bins qp63 = {63};
    }
    scaling: coverpoint frame_cfg_i.scaling_en {bins flat = {0}; bins lists = {1};}
    tiles: coverpoint frame_cfg_i.tile_count {
      bins one = {1}; bins several = {[2 : 63]}; bins all64 = {64};
    }
    bank: coverpoint frame_cfg_i.bank {bins bank0 = {0}; bins bank1 = {1};}
    transform_skip: coverpoint frame_cfg_i.ts_en {bins off = {0}; bins on = {1};}
    quantizer_chroma: cross quantizer, chroma;
    quantizer_depth: cross quantizer, bit_depth;
  endgroup

  // Decode parameters come from the stream header, so they are taken at the first tile
  covergroup decode_frame_cg;
    chroma: coverpoint lane_cfg_i.chroma {
      bins c400 = {CHROMA_400};
      bins c420 = {CHROMA_420};
      bins c422 = {CHROMA_422};
      bins c444 = {CHROMA_444};
    }
    bit_depth: coverpoint lane_cfg_i.bit_depth {
      bins d8 = {8};
      bins d10 = {10};
      bins d12 = {12};
      bins d16 = {16};
      bins other = {9, 11, 13, 14, 15};
    }
    quantizer: coverpoint lane_cfg_i.quant {
      bins uniform = {QUANT_UNIFORM}; bins sign_hiding = {QUANT_SDH}; bins tcq = {QUANT_TCQ};
    }
    scaling: coverpoint lane_cfg_i.scaling_en {bins flat = {0}; bins lists = {1};}
    transform_skip: coverpoint lane_cfg_i.ts_en {bins version1 = {0}; bins version2 = {1};}
  endgroup

  // Frame status at completion
  int unsigned status_bit;
  covergroup frame_status_cg;
    bit_set: coverpoint status_bit {
      bins budget_error = {FS_BUDGET_ERR};
      bins setup_read_error = {FS_SETUP_READ_ERR};
      bins setup_check_error = {FS_SETUP_CHECK_ERR};
      bins write_error = {FS_WRITE_ERR};
      bins tile_error = {FS_TILE_ERR};
    }
  endgroup

  covergroup check_code_cg;
    code: coverpoint check_code_i {
      bins magic = {CHK_MAGIC};
      bins field_range = {CHK_FIELD_RANGE};
      bins table_id = {CHK_TABLE_ID};
      bins slot_range = {CHK_SLOT_RANGE};
      bins coef_size = {CHK_COEF_SIZE};
      bins weight = {CHK_WEIGHT};
      bins budget = {CHK_BUDGET};
    }
  endgroup

  // Tile status bits in the lanes' reports
  covergroup encode_tile_status_cg;
    bit_set: coverpoint status_bit {
      bins read_error = {TS_READ_ERR};
      bins bad_header = {TS_BAD_HEADER};
      bins directory_error = {TS_DIR_ERR};
      bins cap_overflow = {TS_CAP_OVERFLOW};
      bins tail_escape = {TS_ESCAPED};
      bins write_error = {TS_WRITE_ERR};
    }
  endgroup

  covergroup decode_tile_status_cg;
    bit_set: coverpoint status_bit {
      bins read_error = {TS_READ_ERR};
      bins decode_error = {TS_DECODE_ERR};
      bins tail_escape = {TS_ESCAPED};
      bins write_error = {TS_WRITE_ERR};
    }
  endgroup

  encode_frame_cg encode_frames = new;
  decode_frame_cg decode_frames = new;
  frame_status_cg frame_statuses = new;
  check_code_cg check_codes = new;
  encode_tile_status_cg encode_tile_statuses = new;
  decode_tile_status_cg decode_tile_statuses = new;

  // Sample frames, statuses and reports
  logic decode_first_tile_q;
  always @(posedge clk_i) begin
    if (rst_n_i) begin
      if (frame_start_i && frame_cfg_i.dir == DIR_ENCODE) encode_frames.sample();
      if (frame_start_i) decode_first_tile_q <= (frame_cfg_i.dir == DIR_DECODE);
      if (decode_first_tile_q && |(dec_job_valid_i & dec_job_ready_i)) begin
        decode_frames.sample();
        decode_first_tile_q <= 1'b0;
      end
      if (frame_done_i) begin
        for (int b = 0; b < 8; b++) begin
          if (frame_status_i[b]) begin
            status_bit = b;
            frame_statuses.sample();
          end
        end
        if (check_code_i != CHK_NONE) check_codes.sample();
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int b = 0; b < 8; b++) begin
          if (enc_rpt_valid_i[lane] && enc_rpt_ready_i[lane] && enc_rpt_i[lane].status[b]) begin
            status_bit = b;
            encode_tile_statuses.sample();
          end
          if (dec_rpt_valid_i[lane] && dec_rpt_ready_i[lane] && dec_rpt_i[lane].status[b]) begin
            status_bit = b;
            decode_tile_statuses.sample();
          end
        end
      end
    end else begin
      decode_first_tile_q <= 1'b0;
    end
  end

  // Track reads and writes in flight, and the order of read bursts
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned read_ids[$];
  logic read_out_of_order;
  logic read_interleaved;
  logic read_mid_burst_q;
  logic [AXI_ID_W-1:0] read_id_q;

  always @(posedge clk_i) begin
    read_out_of_order = 1'b0;
    read_interleaved  = 1'b0;
    if (!rst_n_i) begin
      reads_open  = 0;
      writes_open = 0;
      read_ids.delete();
      read_mid_burst_q <= 1'b0;
    end else begin
      if (axi_rvalid_i && axi_rready_i) begin
        read_interleaved = read_mid_burst_q && (axi_rid_i != read_id_q);
        read_mid_burst_q <= !axi_rlast_i;
        read_id_q <= axi_rid_i;
        if (axi_rlast_i) begin
          for (int i = 0; i < read_ids.size(); i++) begin
            if (read_ids[i] == int'(axi_rid_i)) begin
              read_out_of_order = (i != 0);
              read_ids.delete(i);
              break;
            end
          end
          if (reads_open != 0) reads_open--;
        end
      end
      if (axi_arvalid_i && axi_arready_i) begin
        read_ids.push_back(int'(axi_arid_i));
        reads_open++;
      end
      if (axi_awvalid_i && axi_awready_i) writes_open++;
      if (axi_bvalid_i && axi_bready_i && writes_open != 0) writes_open--;
    end
  end

  // Count the cycles of one write data wait and the read beats taken during it
  localparam int unsigned LongWriteWait = 1000;
  localparam int unsigned ReadsAheadBeats = 128;
  int unsigned write_wait_cycles;
  int unsigned write_wait_reads;

  always @(posedge clk_i) begin
    if (!rst_n_i || !axi_wvalid_i || axi_wready_i) begin
      write_wait_cycles <= 0;
      write_wait_reads  <= 0;
    end else begin
      write_wait_cycles <= write_wait_cycles + 1;
      write_wait_reads  <= write_wait_reads + 32'(axi_rvalid_i && axi_rready_i);
    end
  end

  // Remember the activity of the last cycle before each reset
  logic rst_n_q;
  logic reset_hit;
  logic reset_released;
  logic encode_busy_q;
  logic decode_busy_q;
  logic reads_open_q;
  logic writes_open_q;
  logic write_burst_q;
  logic table_copy_q;

  assign reset_hit = !rst_n_i && rst_n_q;
  assign reset_released = rst_n_i && !rst_n_q;

  always @(posedge clk_i) begin
    rst_n_q <= rst_n_i;
    if (rst_n_i) begin
      encode_busy_q <= !sched_idle_i && lane_cfg_i.dir == DIR_ENCODE;
      decode_busy_q <= !sched_idle_i && lane_cfg_i.dir == DIR_DECODE;
      reads_open_q  <= reads_open != 0;
      writes_open_q <= writes_open != 0;
      write_burst_q <= axi_wvalid_i && !axi_wlast_i;
      table_copy_q  <= tbl_beat_valid_i;
    end
  end

  // Resets in the middle of traffic, and the first cycle after release
  reset_during_encode :
  cover property (@(posedge clk_i) reset_hit && encode_busy_q);
  reset_during_decode :
  cover property (@(posedge clk_i) reset_hit && decode_busy_q);
  reset_with_reads_open :
  cover property (@(posedge clk_i) reset_hit && reads_open_q);
  reset_with_writes_open :
  cover property (@(posedge clk_i) reset_hit && writes_open_q);
  reset_mid_write_burst :
  cover property (@(posedge clk_i) reset_hit && write_burst_q);
  reset_during_table_copy :
  cover property (@(posedge clk_i) reset_hit && table_copy_q);
  apb_access_after_reset :
  cover property (@(posedge clk_i) reset_released && apb_psel_i);

  // AXI backpressure, order and errors
  read_address_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) axi_arvalid_i && !axi_arready_i);
  write_address_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) axi_awvalid_i && !axi_awready_i);
  write_data_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) axi_wvalid_i && !axi_wready_i);
  reads_during_long_write_wait :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      write_wait_cycles >= LongWriteWait && write_wait_reads >= ReadsAheadBeats);
  reads_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) reads_open == MaxReads);
  read_out_of_order_burst :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) read_out_of_order);
  read_interleaved_beats :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) read_interleaved);
  read_error_response :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      axi_rvalid_i && axi_rready_i && axi_rresp_i != 2'b00);
  write_error_response :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      axi_bvalid_i && axi_bready_i && axi_bresp_i != 2'b00);

  // Register port
  apb_error_response :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      apb_psel_i && apb_penable_i && apb_pready_i && apb_pslverr_i);
  apb_wait_state :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      apb_psel_i && apb_penable_i && !apb_pready_i);
  interrupt_raised :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) irq_i);

  // Lanes
  all_encoder_lanes_busy :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      !sched_idle_i && lane_cfg_i.dir == DIR_ENCODE && enc_job_ready_i == '0);
  all_decoder_lanes_busy :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
      !sched_idle_i && lane_cfg_i.dir == DIR_DECODE && dec_job_ready_i == '0);

endmodule
