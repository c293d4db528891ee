// Reset from an unknown start

module scp_tb_reset_x;

  import scp_pkg::*;

  parameter int unsigned NUM_LANES = 2;
  parameter int unsigned AXI_DATA_W = 128;
  parameter int unsigned RESET_CYCLES = 16;
  parameter int unsigned RUN_CYCLES = 500;

  localparam int unsigned StrbW = AXI_DATA_W / 8;
  localparam logic [APB_ADDR_W-1:0] RegId = 13'h000;
  localparam logic [APB_ADDR_W-1:0] RegStatus = 13'h008;
  localparam int unsigned Controls = 8;
  localparam string ControlName[Controls] = '{
      "axi_awvalid_o",
      "axi_wvalid_o",
      "axi_bready_o",
      "axi_arvalid_o",
      "axi_rready_o",
      "apb_pready_o",
      "apb_pslverr_o",
      "irq_o"
  };

  logic clk;
  logic rst_n;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // AXI
  logic axi_awvalid;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [StrbW-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bready;
  logic axi_arvalid;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_rready;

  scp_top #(
      .NUM_LANES (NUM_LANES),
      .AXI_DATA_W(AXI_DATA_W)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_pstrb_i  (apb_pstrb),
      .apb_pprot_i  (apb_pprot),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o        (irq),
      .axi_awvalid_o(axi_awvalid),
      .axi_awready_i(1'b0),
      .axi_awid_o   (axi_awid),
      .axi_awaddr_o (axi_awaddr),
      .axi_awlen_o  (axi_awlen),
      .axi_awsize_o (axi_awsize),
      .axi_awburst_o(axi_awburst),
      .axi_awlock_o (axi_awlock),
      .axi_awcache_o(axi_awcache),
      .axi_awprot_o (axi_awprot),
      .axi_awqos_o  (axi_awqos),
      .axi_wvalid_o (axi_wvalid),
      .axi_wready_i (1'b0),
      .axi_wdata_o  (axi_wdata),
      .axi_wstrb_o  (axi_wstrb),
      .axi_wlast_o  (axi_wlast),
      .axi_bvalid_i (1'b0),
      .axi_bready_o (axi_bready),
      .axi_bid_i    ('0),
      .axi_bresp_i  (2'b00),
      .axi_arvalid_o(axi_arvalid),
      .axi_arready_i(1'b0),
      .axi_arid_o   (axi_arid),
      .axi_araddr_o (axi_araddr),
      .axi_arlen_o  (axi_arlen),
      .axi_arsize_o (axi_arsize),
      .axi_arburst_o(axi_arburst),
      .axi_arlock_o (axi_arlock),
      .axi_arcache_o(axi_arcache),
      .axi_arprot_o (axi_arprot),
      .axi_arqos_o  (axi_arqos),
      .axi_rvalid_i (1'b0),
      .axi_rready_o (axi_rready),
      .axi_rid_i    ('0),
      .axi_rdata_i  ('0),
      .axi_rresp_i  (2'b00),
      .axi_rlast_i  (1'b0)
  );

  logic [Controls-1:0] controls;
  assign controls = {
    irq, apb_pslverr, apb_pready, axi_rready, axi_arvalid, axi_bready, axi_wvalid, axi_awvalid
  };

  // The valids and readies, and PREADY, that must be low in reset
  localparam logic [Controls-1:0] LowInReset = 8'b0011_1111;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors;
  longint unsigned cycle;
  longint unsigned checked;
  bit in_reset;
  bit checking;

  // Check the control outputs on every rising edge
  always @(posedge clk) begin
    cycle++;
    if (checking) begin
      checked++;
      for (int i = 0; i < Controls; i++) begin
        if ($isunknown(controls[i])) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR [%0d] %s is %b %s", cycle, ControlName[i], controls[i],
                     in_reset ? "in reset" : "after reset");
          end
        end else if (in_reset && LowInReset[i] && controls[i]) begin
          errors++;
          if (errors <= 20) $display("ERROR [%0d] %s high in reset", cycle, ControlName[i]);
        end
      end
    end
  end

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address);
    int unsigned waited;
    @(posedge clk);
    apb_psel  <= 1'b1;
    apb_paddr <= address;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (apb_pready !== 1'b1 && waited < 32);
    if (apb_pready !== 1'b1) begin
      errors++;
      $display("ERROR [%0d] no PREADY for a read of 0x%03h", cycle, address);
    end else if ($isunknown(apb_prdata)) begin
      errors++;
      $display("ERROR [%0d] read of 0x%03h returned %h", cycle, address, apb_prdata);
    end else begin
      $display("[reset_x] read of 0x%03h returned 0x%08h", address, apb_prdata);
    end
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  initial begin
    $display("[reset_x] %0d reset cycles, then %0d cycles", RESET_CYCLES, RUN_CYCLES);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;

    // Start the reset from x, so that every asynchronous reset sees a falling edge
    rst_n = 1'bx;
    #0.001 rst_n = 1'b0;
    in_reset = 1'b1;
    checking = 1'b1;

    // Hold the reset
    repeat (RESET_CYCLES) @(posedge clk);
    $display("[reset_x] reset held for %0d cycles, %0d errors", RESET_CYCLES, errors);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;

    // Run idle, with two register reads in the middle
    repeat (RUN_CYCLES / 2) @(posedge clk);
    apb_read(RegId);
    apb_read(RegStatus);
    repeat (RUN_CYCLES / 2) @(posedge clk);

    checking = 1'b0;
    if (errors != 0) begin
      $fatal(1, "TEST FAILED reset_x: %0d errors in %0d checked cycles", errors, checked);
    end
    $display("TEST PASSED reset_x: %0d checked cycles, %0d in reset", checked, RESET_CYCLES);
    $finish;
  end

endmodule
