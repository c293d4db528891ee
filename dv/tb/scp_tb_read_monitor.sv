// Read channel and landing monitor

module scp_tb_read_monitor #(
    parameter int unsigned NUM_LANES = 8
) (
          scp_tb_if                 bus,
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     axi_arvalid_i,
    input logic                     axi_arready_i,
    input logic                     axi_rvalid_i,
    input logic                     axi_rready_i,
    input logic     [         15:0] slots_busy_i,
    input logic     [NUM_LANES-1:0] q_window_i,
    input logic     [NUM_LANES-1:0] q_room_i,
    input logic     [NUM_LANES-1:0] q_wait_met_i,
    input logic     [NUM_LANES-1:0] land_data_i,
    input logic     [NUM_LANES-1:0] land_reserved_i,
    input logic     [NUM_LANES-1:0] burst_pending_i,
    input logic                     slot_free_i
);

  bit reading;
  bit waiting;

  always @(posedge clk_i) begin
    if (!bus.read_armed || !rst_ni) begin
      reading = 1'b0;
    end else begin
      // Open the frame at its first read address
      if (!reading && axi_arvalid_i && axi_arready_i) begin
        reading = 1'b1;
        bus.rd_first = bus.cycles;
      end

      if (reading && axi_rvalid_i && axi_rready_i) begin
        bus.rd_beats++;
        bus.rd_last = bus.cycles;
      end

      // Count the span in which every lane counts its quantizer's cycles
      if (reading && &q_window_i) begin
        bus.rd_span_cycles++;
        bus.rd_span_slots += longint'($countones(slots_busy_i));
        if (axi_rvalid_i && axi_rready_i) bus.rd_span_beats++;
      end

      // Split the cycles with nothing landed, while the quantizer could take data, by cause
      waiting = 1'b0;
      for (int i = 0; i < NUM_LANES; i++) begin
        if (q_window_i[i] && q_room_i[i] && q_wait_met_i[i] && !land_data_i[i]) begin
          waiting = 1'b1;
          bus.land_empty[i]++;
          if (land_reserved_i[i]) bus.land_empty_out[i]++;
          else if (!burst_pending_i[i]) bus.land_empty_no_burst[i]++;
          else if (!slot_free_i) bus.land_empty_no_slot[i]++;
        end
      end

      // Count the read channel's load while some lane waits
      if (reading && waiting) begin
        bus.rd_wait_cycles++;
        if (axi_rvalid_i && axi_rready_i) bus.rd_wait_beats++;
      end
    end
  end

endmodule
