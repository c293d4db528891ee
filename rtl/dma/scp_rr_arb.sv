// Round-robin arbiter

module scp_rr_arb #(
    parameter  int unsigned WIDTH = 4,
    localparam int unsigned IdxW  = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] req_i,
    input  logic             take_i,
    output logic             gnt_valid_o,
    output logic [WIDTH-1:0] gnt_o,
    output logic [ IdxW-1:0] gnt_idx_o
);

  `include "scp_assert.svh"

  logic [WIDTH-1:0] mask_q;
  logic [WIDTH-1:0] mask_d;
  logic [WIDTH-1:0] masked_req;
  logic [WIDTH-1:0] first_masked;
  logic [WIDTH-1:0] first_any;

  // Pick the lowest requester above the last winner, else the lowest
  assign masked_req = req_i & mask_q;
  assign first_masked = masked_req & (~masked_req + WIDTH'(1));
  assign first_any = req_i & (~req_i + WIDTH'(1));
  assign gnt_o = (masked_req != '0) ? first_masked : first_any;
  assign gnt_valid_o = (req_i != '0);

  // Encode the winner
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IdxW'(i);
      end
    end
  end

  // Move priority past the winner
  assign mask_d = ~((gnt_o << 1) - WIDTH'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (take_i && gnt_valid_o) begin
      mask_q <= mask_d;
    end
  end

`ifndef SYNTHESIS
  // Count the grants each waiting requester has watched go elsewhere
  logic [WIDTH-1:0][IdxW:0] passed_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_over_q <= '0;
    end else begin
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (!req_i[i] || (take_i && gnt_o[i])) begin
          passed_over_q[i] <= '0;
        end else if (take_i && gnt_valid_o) begin
          passed_over_q[i] <= passed_over_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < WIDTH; i++) begin : gen_fair
    `SCP_ASSERT(granted_within_one_round, 32'(passed_over_q[i]) < WIDTH)
  end
`endif

  `SCP_ASSERT(gnt_onehot, $onehot0(gnt_o))
  `SCP_ASSERT(gnt_in_req, (gnt_o & ~req_i) == '0)

endmodule
