// Cover points of the register block and context banks

module scp_tb_cover_regs
  import scp_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   access_i,
    input logic                   write_i,
    input logic                   table_access_i,
    input logic                   table_bank_i,
    input logic [TABLE_BANKS-1:0] bank_busy_i,
    input logic                   engine_busy_i,
    input logic                   doorbell_refused_i,
    input logic [  IRQ_WIDTH-1:0] irq_set_i,
    input logic [ RING_IDX_W-1:0] ring_fill_i
);

  logic table_write;
  assign table_write = access_i && write_i && table_access_i;

  table_write_to_busy_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_write && bank_busy_i[table_bank_i]);
  table_reload_while_frame_runs :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      table_write && !bank_busy_i[table_bank_i] && engine_busy_i);
  both_banks_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_busy_i == '1);
  doorbell_on_full_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni) doorbell_refused_i);
  ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_fill_i == RING_IDX_W'(RING_DEPTH));
  descriptor_error_interrupt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set_i[IRQ_DESC_ERR]);
  frame_error_interrupt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set_i[IRQ_FRAME_ERR]);

endmodule
