// APB registers and descriptor ring

module scp_regs
  import scp_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 8,
    parameter int unsigned AXI_DATA_W = 256
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            apb_psel_i,
    input  logic                            apb_penable_i,
    input  logic                            apb_pwrite_i,
    input  logic          [ APB_ADDR_W-1:0] apb_paddr_i,
    input  logic          [           31:0] apb_pwdata_i,
    input  logic          [            3:0] apb_pstrb_i,
    // Protection is ignored by this port
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [            2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [           31:0] apb_prdata_o,
    output logic                            apb_pready_o,
    output logic                            apb_pslverr_o,
    output logic                            irq_o,
    input  logic                            sched_idle_i,
    output logic                            frame_start_o,
    output frame_cfg_t                      frame_cfg_o,
    input  logic                            frame_done_i,
    input  frame_status_t                   frame_status_i,
    input  logic          [           31:0] frame_bytes_i,
    input  check_e                          check_code_i,
    input  logic          [2*NUM_LANES-1:0] tbl_req_i,
    output logic          [2*NUM_LANES-1:0] tbl_gnt_o,
    output logic                            tbl_beat_valid_o,
    output table_beat_t                     tbl_beat_o
);

  `include "scp_assert.svh"

  localparam int unsigned WordAddrW = APB_ADDR_W - 2;
  localparam int unsigned EntryAddrW = $clog2(TABLE_BANKS * TABLE_ENTRIES);
  localparam int unsigned RingSlotW = $clog2(RING_DEPTH);
  localparam int unsigned WordIdxW = $clog2(DESC_WORDS);

  // Word addresses
  localparam logic [WordAddrW-1:0] AddrId = WordAddrW'('h000 >> 2);
  localparam logic [WordAddrW-1:0] AddrConfig = WordAddrW'('h004 >> 2);
  localparam logic [WordAddrW-1:0] AddrStatus = WordAddrW'('h008 >> 2);
  localparam logic [WordAddrW-1:0] AddrRingProd = WordAddrW'('h010 >> 2);
  localparam logic [WordAddrW-1:0] AddrRingCons = WordAddrW'('h014 >> 2);
  localparam logic [WordAddrW-1:0] AddrDoorbell = WordAddrW'('h018 >> 2);
  localparam logic [WordAddrW-1:0] AddrComplete = WordAddrW'('h01C >> 2);
  localparam logic [WordAddrW-1:0] AddrIrqStatus = WordAddrW'('h020 >> 2);
  localparam logic [WordAddrW-1:0] AddrIrqEnable = WordAddrW'('h024 >> 2);
  localparam logic [WordAddrW-1:0] AddrLastStatus = WordAddrW'('h028 >> 2);
  localparam logic [WordAddrW-1:0] AddrLastBytes = WordAddrW'('h02C >> 2);
  localparam logic [WordAddrW-1:0] AddrTableId0 = WordAddrW'('h030 >> 2);
  localparam logic [WordAddrW-1:0] AddrTableId1 = WordAddrW'('h034 >> 2);

  // Frame status bits that alone raise no frame error
  localparam int unsigned TailEscapeBit = 8 + TS_ESCAPED;
  localparam int unsigned LossyBit = 8 + TS_LOSSY;
  localparam frame_status_t StatusOnly = frame_status_t'((1 << TailEscapeBit) | (1 << LossyBit));

  typedef enum logic [1:0] {
    AP_IDLE,
    AP_TABLE,
    AP_RESP
  } apb_state_e;

  typedef enum logic [1:0] {
    EN_IDLE,
    EN_CHECK,
    EN_ACTIVE
  } engine_state_e;

  // Bus side
  apb_state_e apb_state_q, apb_state_d;
  logic pready_q;
  logic pslverr_q, pslverr_d;
  logic [31:0] prdata_q, prdata_d;
  logic access;
  logic [WordAddrW-1:0] word_addr;
  logic is_ring;
  logic is_table;
  logic table_bank;
  logic [EntryAddrW-1:0] table_entry;
  logic [RingSlotW-1:0] ring_slot;
  logic [WordIdxW-1:0] ring_word;
  logic reg_write;
  logic [31:0] byte_mask;

  // Ring and frame control
  logic [31:0] ring_q[RING_DEPTH][DESC_WORDS];
  logic [RING_IDX_W-1:0] prod_q;
  logic [RING_IDX_W-1:0] cons_q;
  logic [RING_IDX_W-1:0] fill;
  logic [RING_DEPTH-1:0] slot_pending;
  logic take;
  logic [31:0] take_words[DESC_WORDS];
  // Reserved descriptor bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  desc_ctrl_t take_ctrl;
  desc_ctrl_t [RING_DEPTH-1:0] slot_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic doorbell_ok;
  engine_state_e engine_q;
  frame_cfg_t cfg_q;
  logic frame_start_q;
  logic desc_ok;
  logic ts_ok;
  logic lossless_ok;
  logic [15:0] grid;
  logic [31:0] complete_q;
  frame_status_t last_status_q;
  logic [31:0] last_bytes_q;
  check_e last_code_q;
  logic [TABLE_BANKS-1:0] bank_busy;
  logic [31:0] table_id_q[TABLE_BANKS];

  // Interrupts
  logic [IRQ_WIDTH-1:0] irq_status_q;
  logic [IRQ_WIDTH-1:0] irq_enable_q;
  logic [IRQ_WIDTH-1:0] irq_set;
  logic [IRQ_WIDTH-1:0] irq_clear;

  // Table
  logic table_port_free;
  logic table_rd_en;
  logic table_wr_en;
  logic [31:0] table_rd_data;
  logic apb_table_wait;

  // Decode the access
  assign access = apb_psel_i && apb_penable_i && (apb_state_q == AP_IDLE);
  assign word_addr = apb_paddr_i[APB_ADDR_W-1:2];
  assign is_table = apb_paddr_i[APB_ADDR_W-1];
  assign table_bank = apb_paddr_i[APB_ADDR_W-2];
  assign table_entry = {table_bank, apb_paddr_i[2+:EntryAddrW-1]};
  assign is_ring = !is_table && (word_addr[WordAddrW-2:RingSlotW+WordIdxW] == 'd1);
  assign ring_slot = word_addr[WordIdxW+:RingSlotW];
  assign ring_word = word_addr[WordIdxW-1:0];

  for (genvar b = 0; b < 4; b++) begin : gen_byte_mask
    assign byte_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
  end

  // Count pending descriptors
  assign fill = prod_q - cons_q;

  always_comb begin
    for (int s = 0; s < RING_DEPTH; s++) begin
      slot_pending[s] = ({1'b0, 2'(RingSlotW'(s) - cons_q[RingSlotW-1:0])} < fill);
    end
  end

  // Mark banks named by the frame or by a pending descriptor
  always_comb begin
    bank_busy = '0;
    if (engine_q != EN_IDLE) begin
      bank_busy[cfg_q.bank] = 1'b1;
    end
    for (int s = 0; s < RING_DEPTH; s++) begin
      slot_ctrl[s] = desc_ctrl_t'(ring_q[s][0]);
      if (slot_pending[s]) begin
        bank_busy[slot_ctrl[s].bank] = 1'b1;
      end
    end
  end

  // Take the oldest descriptor when the scheduler is idle
  assign take = (engine_q == EN_IDLE) && (fill != '0) && sched_idle_i;
  assign doorbell_ok = (fill != RING_IDX_W'(RING_DEPTH)) || take;

  // Answer the access
  always_comb begin
    apb_state_d = apb_state_q;
    prdata_d = '0;
    pslverr_d = 1'b0;
    reg_write = 1'b0;
    table_rd_en = 1'b0;
    table_wr_en = 1'b0;
    apb_table_wait = 1'b0;

    unique case (apb_state_q)
      AP_IDLE: begin
        if (access) begin
          apb_state_d = AP_RESP;
          if (is_table) begin
            if (apb_pwrite_i) begin
              pslverr_d   = bank_busy[table_bank];
              table_wr_en = !bank_busy[table_bank];
            end else begin
              apb_table_wait = 1'b1;
              if (table_port_free) begin
                table_rd_en = 1'b1;
                apb_state_d = AP_TABLE;
              end else begin
                apb_state_d = AP_IDLE;
              end
            end
          end else if (is_ring) begin
            prdata_d  = ring_q[ring_slot][ring_word];
            pslverr_d = apb_pwrite_i && slot_pending[ring_slot];
            reg_write = apb_pwrite_i && !slot_pending[ring_slot];
          end else begin
            reg_write = apb_pwrite_i;
            unique case (word_addr)
              AddrId: prdata_d = BLOCK_ID;
              AddrConfig: prdata_d = {16'd0, 8'(AXI_DATA_W / 8), 8'(NUM_LANES)};
              AddrStatus: begin
                prdata_d[0]   = (engine_q != EN_IDLE);
                prdata_d[1]   = (engine_q != EN_IDLE) && (cfg_q.dir == DIR_DECODE);
                prdata_d[5:2] = last_code_q;
                prdata_d[8:6] = fill;
              end
              AddrRingProd: prdata_d[RING_IDX_W-1:0] = prod_q;
              AddrRingCons: prdata_d[RING_IDX_W-1:0] = cons_q;
              AddrDoorbell: pslverr_d = apb_pwrite_i && !doorbell_ok;
              AddrComplete: prdata_d = complete_q;
              AddrIrqStatus: prdata_d[IRQ_WIDTH-1:0] = irq_status_q;
              AddrIrqEnable: prdata_d[IRQ_WIDTH-1:0] = irq_enable_q;
              AddrLastStatus: prdata_d[15:0] = last_status_q;
              AddrLastBytes: prdata_d = last_bytes_q;
              AddrTableId0: begin
                prdata_d  = table_id_q[0];
                pslverr_d = apb_pwrite_i && bank_busy[0];
              end
              AddrTableId1: begin
                prdata_d  = table_id_q[1];
                pslverr_d = apb_pwrite_i && bank_busy[1];
              end
              default: begin
                pslverr_d = 1'b1;
                reg_write = 1'b0;
              end
            endcase
          end
        end
      end

      AP_TABLE: begin
        prdata_d = table_rd_data;
        apb_state_d = AP_RESP;
      end

      AP_RESP: begin
        apb_state_d = AP_IDLE;
      end

      default: apb_state_d = AP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= AP_IDLE;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      pready_q <= (apb_state_d == AP_RESP);
      if (apb_state_d == AP_RESP) begin
        pslverr_q <= pslverr_d;
        prdata_q  <= prdata_d;
      end else begin
        pslverr_q <= 1'b0;
        prdata_q  <= '0;
      end
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o  = prdata_q;

  // Write ring slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < RING_DEPTH; s++) begin
        for (int w = 0; w < DESC_WORDS; w++) begin
          ring_q[s][w] <= '0;
        end
      end
    end else if (reg_write && is_ring) begin
      ring_q[ring_slot][ring_word] <= (ring_q[ring_slot][ring_word] & ~byte_mask) |
          (apb_pwdata_i & byte_mask);
    end
  end

  // Identifiers survive reset together with the banks they name
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < TABLE_BANKS; b++) begin
      if (reg_write && !is_ring && !bank_busy[b] &&
          (word_addr == AddrTableId0 + WordAddrW'(b))) begin
        table_id_q[b] <= (table_id_q[b] & ~byte_mask) | (apb_pwdata_i & byte_mask);
      end
    end
  end

  // Transform skip needs a residual that fits 16 bits and a table with its contexts
  assign ts_ok = (cfg_q.bit_depth != 5'd16) &&
      (cfg_q.table_id[TABLE_VERSION_LSB+:TABLE_VERSION_W] != '0);

  // Lossless adds its start QP and the Rice parameter range
  assign lossless_ok = ts_ok && (cfg_q.init_qp == QP_W'(LOSSLESS_QP)) &&
      (cfg_q.rice >= RICE_W'(RICE_MIN)) && (cfg_q.rice <= RICE_W'(RICE_MAX));

  // Latch and check the descriptor
  always_comb begin
    grid = 16'(cfg_q.tile_cols) * 16'(cfg_q.tile_rows);
    if (cfg_q.dir == DIR_DECODE) begin
      desc_ok = (cfg_q.coef_base[4:0] == '0) && (cfg_q.stream_base[4:0] == '0) &&
          (cfg_q.record_base[4:0] == '0) && (cfg_q.stream_size >= 32'(STREAM_HDR_BYTES));
    end else begin
      desc_ok = (cfg_q.bit_depth >= 5'd8) && (cfg_q.bit_depth <= 5'd16) &&
          ((cfg_q.quant != QUANT_LOSSLESS) || lossless_ok) &&
          (cfg_q.width != '0) && (cfg_q.height != '0) && (grid != '0) &&
          (grid <= 16'(MAX_TILES)) && (cfg_q.coef_base[4:0] == '0) &&
          (cfg_q.stream_base[4:0] == '0) && (cfg_q.scaling_base[4:0] == '0) &&
          (cfg_q.record_base[4:0] == '0) && (cfg_q.cap_table[4:0] == '0) &&
          (!cfg_q.ts_en || ts_ok);
    end
  end

  assign take_words = ring_q[cons_q[RingSlotW-1:0]];
  assign take_ctrl  = desc_ctrl_t'(take_words[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= EN_IDLE;
      cfg_q <= '0;
      frame_start_q <= 1'b0;
      cons_q <= '0;
      complete_q <= '0;
      last_status_q <= '0;
      last_bytes_q <= '0;
      last_code_q <= CHK_NONE;
    end else begin
      frame_start_q <= 1'b0;
      unique case (engine_q)
        EN_IDLE: begin
          if (take) begin
            cfg_q <= '0;
            cfg_q.dir <= take_ctrl.dir;
            cfg_q.bank <= take_ctrl.bank;
            cfg_q.coef_base <= {take_words[5][7:0], take_words[4]};
            cfg_q.stream_base <= {take_words[7][7:0], take_words[6]};
            cfg_q.record_base <= {take_words[11][7:0], take_words[10]};
            cfg_q.stream_size <= take_words[12];
            cfg_q.coef_size <= take_words[13];
            cfg_q.table_id <= table_id_q[take_ctrl.bank];
            cfg_q.desc_index <= cons_q;
            if (take_ctrl.dir == DIR_ENCODE) begin
              cfg_q.chroma <= take_ctrl.chroma;
              cfg_q.quant <= take_ctrl.quant;
              cfg_q.scaling_en <= take_ctrl.scaling_en;
              cfg_q.ts_en <= take_ctrl.ts_en;
              cfg_q.bit_depth <= take_ctrl.bit_depth;
              cfg_q.init_qp <= take_ctrl.init_qp;
              cfg_q.rice <= take_ctrl.rice;
              cfg_q.cap_table <= {take_words[15][7:0], take_words[14]};
              cfg_q.width <= take_words[1][15:0];
              cfg_q.height <= take_words[1][31:16];
              cfg_q.tile_cols <= take_words[2][7:0];
              cfg_q.tile_rows <= take_words[2][15:8];
              cfg_q.budget_bits <= take_words[3];
              cfg_q.scaling_base <= {take_words[9][7:0], take_words[8]};
            end
            cons_q   <= cons_q + 1'b1;
            engine_q <= EN_CHECK;
          end
        end

        EN_CHECK: begin
          if (desc_ok) begin
            cfg_q.tile_count <= (cfg_q.dir == DIR_ENCODE) ? grid[TILE_CNT_W-1:0] : '0;
            frame_start_q <= 1'b1;
            engine_q <= EN_ACTIVE;
          end else begin
            complete_q <= complete_q + 1'b1;
            last_status_q <= frame_status_t'(1 << FS_DESC_ERR);
            last_bytes_q <= '0;
            engine_q <= EN_IDLE;
          end
        end

        EN_ACTIVE: begin
          if (frame_done_i) begin
            complete_q <= complete_q + 1'b1;
            last_status_q <= frame_status_i;
            last_bytes_q <= frame_bytes_i;
            if (cfg_q.dir == DIR_DECODE) begin
              last_code_q <= check_code_i;
            end
            engine_q <= EN_IDLE;
          end
        end

        default: engine_q <= EN_IDLE;
      endcase
    end
  end

  assign frame_start_o = frame_start_q;
  assign frame_cfg_o   = cfg_q;

  // Advance the producer on an accepted doorbell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q <= '0;
    end else if (reg_write && !is_ring && (word_addr == AddrDoorbell) && doorbell_ok) begin
      prod_q <= prod_q + 1'b1;
    end
  end

  // Set and clear interrupt status
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DESC_ERR] = (engine_q == EN_CHECK) && !desc_ok;
    irq_set[IRQ_FRAME_DONE] = (engine_q == EN_ACTIVE) && frame_done_i;
    irq_set[IRQ_FRAME_ERR] = (engine_q == EN_ACTIVE) && frame_done_i &&
        ((frame_status_i & ~StatusOnly) != '0);
    irq_clear = '0;
    if (reg_write && !is_ring && (word_addr == AddrIrqStatus) && apb_pstrb_i[0]) begin
      irq_clear = apb_pwdata_i[IRQ_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (reg_write && !is_ring && (word_addr == AddrIrqEnable) && apb_pstrb_i[0]) begin
        irq_enable_q <= apb_pwdata_i[IRQ_WIDTH-1:0];
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  scp_regs_table #(
      .NUM_LANES(NUM_LANES)
  ) u_table (
      .clk_i,
      .rst_ni,
      .apb_wait_i (apb_table_wait),
      .port_free_o(table_port_free),
      .rd_en_i    (table_rd_en),
      .rd_addr_i  (table_entry),
      .rd_data_o  (table_rd_data),
      .wr_en_i    (table_wr_en),
      .wr_addr_i  (table_entry),
      .wr_data_i  (apb_pwdata_i),
      .wr_strb_i  (apb_pstrb_i),
      .copy_bank_i(cfg_q.bank),
      .tbl_req_i,
      .tbl_gnt_o,
      .tbl_beat_valid_o,
      .tbl_beat_o
  );

  `SCP_ASSERT(fill_bound, fill <= RING_IDX_W'(RING_DEPTH))
  `SCP_ASSERT(start_pulse, frame_start_o |=> !frame_start_o)
  `SCP_ASSERT(start_when_idle, frame_start_o |-> sched_idle_i)
  `SCP_ASSERT(done_when_active, frame_done_i |-> (engine_q == EN_ACTIVE))
  `SCP_ASSERT(cfg_held, (engine_q == EN_ACTIVE) |=> $stable(frame_cfg_o) || $past(frame_done_i))
  `SCP_ASSERT(active_bank_busy, (engine_q == EN_ACTIVE) |-> bank_busy[cfg_q.bank])
  `SCP_ASSERT(no_busy_table_write, table_wr_en |-> !bank_busy[table_bank])
  `SCP_ASSERT(ready_pulse, apb_pready_o |=> !apb_pready_o)
  `SCP_ASSERT(ready_in_access, apb_pready_o |-> apb_psel_i && apb_penable_i)
  `SCP_ASSERT_KNOWN(irq_known, irq_o)
  `SCP_ASSERT_KNOWN(ready_known, apb_pready_o)
  `SCP_COVER(doorbell_on_take, take && reg_write && (word_addr == AddrDoorbell))
  `SCP_COVER(w1c_on_set, (irq_set & irq_clear) != '0)
  `SCP_COVER(ring_full, fill == RING_IDX_W'(RING_DEPTH))

endmodule
