// Cover points of the read slots held by each DMA client

module scp_tb_cover_dma #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned SLOT_CAP  = 8,
    parameter int unsigned CAP_W     = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [2*NUM_LANES:0][CAP_W-1:0] outstanding_i
);

  int unsigned lane;

  // Client 0 reads the setup data, then one client for each encoder and decoder lane
  covergroup setup_slots_cg;
    at_maximum: coverpoint lane {bins setup = {0};}
  endgroup

  covergroup encoder_slots_cg;
    at_maximum: coverpoint lane {bins lane[] = {[0 : 7]};}
  endgroup

  covergroup decoder_slots_cg;
    at_maximum: coverpoint lane {bins lane[] = {[0 : 7]};}
  endgroup

  setup_slots_cg   setup_slots = new;
  encoder_slots_cg encoder_slots = new;
  decoder_slots_cg decoder_slots = new;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      lane = 0;
      if (outstanding_i[0] == CAP_W'(SLOT_CAP)) setup_slots.sample();
      for (int i = 0; i < NUM_LANES; i++) begin
        lane = i;
        if (outstanding_i[1+i] == CAP_W'(SLOT_CAP)) encoder_slots.sample();
        if (outstanding_i[1+NUM_LANES+i] == CAP_W'(SLOT_CAP)) decoder_slots.sample();
      end
    end
  end

endmodule
