// Bypass field decoder

module scp_bacd_field
  import scp_pkg::*;
  import scp_bacd_pkg::*;
(
    input  bacd_state_e                  state_i,
    input  field_t                       field_i,
    input  logic        [BYPASS_MAX-1:0] byp_bins_i,
    input  logic        [           1:0] rice_i,
    input  logic        [    RICE_W-1:0] ts_rice_i,
    input  logic        [           1:0] tcq_i,
    input  logic        [          15:0] partial_abs_i,
    output field_t                       field_next_o,
    output logic                         done_o,
    output logic                         error_o,
    output logic        [           2:0] bins_o,
    output logic        [    FieldW-1:0] result_o,
    output logic        [      FieldW:0] rem_level_o,
    output logic        [    FieldW-1:0] abs_level_o
);

  `include "scp_assert.svh"

  // Field kind and Rice parameter
  field_kind_e field_kind;
  logic [RICE_W-1:0] field_param;

  always_comb begin
    case (state_i)
      StQpValue: field_kind = FieldExpGolomb;
      StRemainder, StAbs, StTsRem, StTsAbs: field_kind = FieldRice;
      default: field_kind = FieldFixed;
    endcase
    field_param = (state_i inside {StTsRem, StTsAbs}) ? ts_rice_i :
        (field_kind == FieldRice) ? RICE_W'(rice_i) : '0;
  end

  always_comb begin
    logic [FieldStepW-1:0] step;
    field_t f;
    logic stop;
    f = field_i;
    stop = 1'b0;
    done_o = 1'b0;
    error_o = 1'b0;
    bins_o = '0;
    for (int k = 0; k < BYPASS_MAX; k++) begin
      if (!stop) begin
        step = field_step(f, field_kind, field_param, byp_bins_i[k]);
        f = step[$bits(field_t)-1:0];
        bins_o = 3'(k + 1);
        if (step[$bits(field_t)+1] || step[$bits(field_t)]) begin
          stop = 1'b1;
          error_o = step[$bits(field_t)+1];
          done_o = step[$bits(field_t)];
        end
      end
    end
    field_next_o = f;
    result_o = f.base + f.value;
  end

  // Complete a remainder or an absolute level
  logic [FieldW-1:0] pos0;

  always_comb begin
    rem_level_o = FieldW'(partial_abs_i) + {result_o, 1'b0};
    pos0 = ((tcq_i < 2'd2) ? FieldW'(1) : FieldW'(2)) << field_param;
    if (result_o == pos0) begin
      abs_level_o = '0;
    end else if (result_o < pos0) begin
      abs_level_o = result_o + FieldW'(1);
    end else begin
      abs_level_o = result_o;
    end
  end

endmodule
