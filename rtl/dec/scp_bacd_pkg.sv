// Decoder parser definitions

package scp_bacd_pkg;

  import scp_pkg::*;

  localparam int unsigned GroupPos = 16;
  // A lossless Rice escape at parameter 8 with 14 ones reaches 2^24
  localparam int unsigned FieldW = 25;
  localparam int unsigned AbsSat = 127;
  localparam logic [RANGE_W-1:0] RangeInit = 9'd510;
  localparam logic [16:0] LevelMax = 17'd32768;

  typedef logic [CTX_IDX_W-1:0] ctx_idx_t;

  typedef enum logic [5:0] {
    StIdle,
    StStart,
    StInit,
    StTail,
    StRow,
    StShapeHigh,
    StShapeLow,
    StQpFlag,
    StQpSign,
    StQpValue,
    StCbf,
    StLastX,
    StLastY,
    StLastXSuffix,
    StLastYSuffix,
    StGroupFlag,
    StSig,
    StGt1,
    StPar,
    StGt3,
    StPass,
    StRemainder,
    StAbs,
    StSign,
    StHidden,
    StTsFlag,
    StTsGroupFlag,
    StTsSig,
    StTsSign,
    StTsGt1,
    StTsPar,
    StTsGtx,
    StTsRem,
    StTsAbs,
    StTsAbsSign,
    StCommit,
    StEnd,
    StAlign,
    StRaw,
    StDrop,
    StFinish,
    StWait,
    StReport
  } bacd_state_e;

  typedef enum logic [1:0] {
    FieldPrefix,
    FieldSuffix,
    FieldEscape
  } field_phase_e;

  typedef enum logic [1:0] {
    FieldFixed,
    FieldExpGolomb,
    FieldRice
  } field_kind_e;

  typedef struct packed {
    field_phase_e      phase;
    logic [4:0]        ones;
    logic [4:0]        bits;
    logic [FieldW-1:0] value;
    logic [FieldW-1:0] base;
  } field_t;

  localparam int unsigned FieldStepW = $bits(field_t) + 2;

  // Position n of a group as {y, x}
  function automatic logic [3:0] scan_pos(input logic [3:0] n);
    logic [3:0] xy;
    case (n)
      4'd0: xy = {2'd0, 2'd0};
      4'd1: xy = {2'd1, 2'd0};
      4'd2: xy = {2'd0, 2'd1};
      4'd3: xy = {2'd2, 2'd0};
      4'd4: xy = {2'd1, 2'd1};
      4'd5: xy = {2'd0, 2'd2};
      4'd6: xy = {2'd3, 2'd0};
      4'd7: xy = {2'd2, 2'd1};
      4'd8: xy = {2'd1, 2'd2};
      4'd9: xy = {2'd0, 2'd3};
      4'd10: xy = {2'd3, 2'd1};
      4'd11: xy = {2'd2, 2'd2};
      4'd12: xy = {2'd1, 2'd3};
      4'd13: xy = {2'd3, 2'd2};
      4'd14: xy = {2'd2, 2'd3};
      default: xy = {2'd3, 2'd3};
    endcase
    return xy;
  endfunction

  function automatic logic [3:0] scan_index(input logic [1:0] x, input logic [1:0] y);
    logic [3:0] n;
    n = '0;
    for (int k = 0; k < GroupPos; k++) begin
      if (scan_pos(4'(k)) == {y, x}) begin
        n = 4'(k);
      end
    end
    return n;
  endfunction

  // True where position a of a group lies in the template of its position b
  function automatic logic in_template(input logic [3:0] a, input logic [3:0] b);
    logic [3:0] pa;
    logic [3:0] pb;
    logic [2:0] dx;
    logic [2:0] dy;
    pa = scan_pos(a);
    pb = scan_pos(b);
    dx = 3'(pa[1:0]) - 3'(pb[1:0]);
    dy = 3'(pa[3:2]) - 3'(pb[3:2]);
    return ({dy, dx} == {3'd0, 3'd1}) || ({dy, dx} == {3'd0, 3'd2}) ||
        ({dy, dx} == {3'd1, 3'd0}) || ({dy, dx} == {3'd2, 3'd0}) || ({dy, dx} == {3'd1, 3'd1});
  endfunction

  // Predecessor of a group in the diagonal scan, as {gy, gx}
  function automatic logic [5:0] group_prev(input logic [2:0] gx, input logic [2:0] gy,
                                            input logic [2:0] wg_last, input logic [2:0] hg_last);
    logic [3:0] diag;
    logic [2:0] x;
    if (gx != '0 && gy != hg_last) begin
      return {gy + 3'd1, gx - 3'd1};
    end
    diag = 4'(gx) + 4'(gy) - 4'd1;
    x = (diag > 4'(wg_last)) ? wg_last : diag[2:0];
    return {3'(diag - 4'(x)), x};
  endfunction

  // Successor of a group in the diagonal scan, as {gy, gx}
  function automatic logic [5:0] group_next(input logic [2:0] gx, input logic [2:0] gy,
                                            input logic [2:0] wg_last, input logic [2:0] hg_last);
    logic [3:0] diag;
    logic [2:0] y;
    if (gy != '0 && gx != wg_last) begin
      return {gy - 3'd1, gx + 3'd1};
    end
    diag = 4'(gx) + 4'(gy) + 4'd1;
    y = (diag > 4'(hg_last)) ? hg_last : diag[2:0];
    return {y, 3'(diag - 4'(y))};
  endfunction

  // Lowest set position of a group mask, with a flag for an empty mask
  function automatic logic [4:0] first_set(input logic [GroupPos-1:0] mask);
    logic [4:0] n;
    n = 5'd16;
    for (int k = GroupPos - 1; k >= 0; k--) begin
      if (mask[k]) begin
        n = 5'(k);
      end
    end
    return n;
  endfunction

  // Sign context offset of a transform-skip position from its left and above neighbours
  function automatic logic [1:0] ts_sign_offset(input logic left_nz, input logic left_neg,
                                                input logic above_nz, input logic above_neg);
    logic positive;
    logic negative;
    positive = (left_nz && !left_neg) || (above_nz && !above_neg);
    negative = (left_nz && left_neg) || (above_nz && above_neg);
    if (positive == negative) begin
      return 2'd0;
    end
    return positive ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [1:0] tcq_next(input logic [1:0] s, input logic parity);
    logic [1:0] next;
    case (s)
      2'd0: next = parity ? 2'd2 : 2'd0;
      2'd1: next = parity ? 2'd0 : 2'd2;
      2'd2: next = parity ? 2'd3 : 2'd1;
      default: next = parity ? 2'd1 : 2'd3;
    endcase
    return next;
  endfunction

  // Context indexes
  function automatic ctx_idx_t sig_index(input logic chroma, input logic [1:0] s,
                                         input logic [5:0] psum, input logic [5:0] diag);
    logic [5:0] fs;
    logic [5:0] t;
    fs = (psum + 6'd1) >> 1;
    fs = (fs > 6'd3) ? 6'd3 : fs;
    t  = (s == 2'd0) ? 6'd0 : 6'(s - 2'd1);
    if (!chroma) begin
      return ctx_idx_t'(CTX_SIG_LUMA) + ctx_idx_t'(12 * t) + ctx_idx_t'(fs) +
          ((diag < 6'd2) ? ctx_idx_t'(8) : (diag < 6'd5) ? ctx_idx_t'(4) : ctx_idx_t'(0));
    end
    return ctx_idx_t'(CTX_SIG_CHROMA) + ctx_idx_t'(8 * t) + ctx_idx_t'(fs) +
        ((diag < 6'd2) ? ctx_idx_t'(4) : ctx_idx_t'(0));
  endfunction

  function automatic ctx_idx_t gt_index(input ctx_idx_t base, input logic chroma, input logic last,
                                        input logic [5:0] excess, input logic [5:0] diag);
    logic [5:0] fg;
    logic [5:0] offset;
    fg = (excess > 6'd4) ? 6'd4 : excess;
    if (last) begin
      offset = '0;
    end else if (!chroma) begin
      offset = fg + ((diag == 6'd0) ? 6'd16 : (diag < 6'd3) ? 6'd11 : (diag < 6'd10) ? 6'd6 : 6'd1);
    end else begin
      offset = fg + ((diag == 6'd0) ? 6'd6 : 6'd1);
    end
    return base + (chroma ? ctx_idx_t'(CTX_GTX_CHROMA) : ctx_idx_t'(0)) + ctx_idx_t'(offset);
  endfunction

  function automatic ctx_idx_t last_index(input ctx_idx_t base, input logic chroma,
                                          input logic [2:0] dim_log, input logic [3:0] bin);
    logic [4:0] offset;
    logic [1:0] shift;
    if (chroma) begin
      offset = 5'(CTX_LAST_CHROMA);
      shift  = (dim_log > 3'd4) ? 2'd2 : 2'(dim_log - 3'd2);
    end else begin
      case (dim_log)
        3'd2: offset = 5'd0;
        3'd3: offset = 5'd3;
        3'd4: offset = 5'd6;
        3'd5: offset = 5'd10;
        default: offset = 5'd15;
      endcase
      shift = (dim_log == 3'd2) ? 2'd0 : 2'd1;
    end
    return base + ctx_idx_t'(offset) + (ctx_idx_t'(bin) >> shift);
  endfunction

  // Smallest coordinate of a last-position prefix above 3
  function automatic logic [POS_W-1:0] group_min(input logic [3:0] prefix);
    return POS_W'({1'b1, prefix[0]}) << (prefix[3:1] - 3'd1);
  endfunction

  function automatic logic [1:0] rice_param(input logic [9:0] sum);
    return (sum < 10'd7) ? 2'd0 : (sum < 10'd14) ? 2'd1 : (sum < 10'd28) ? 2'd2 : 2'd3;
  endfunction

  // One bypass bin of a field; returns the new state, done and error in the top bits
  function automatic logic [FieldStepW-1:0] field_step(
      input field_t f, input field_kind_e kind, input logic [RICE_W-1:0] param, input logic bin);
    field_t next;
    logic   done;
    logic   error;
    next  = f;
    done  = 1'b0;
    error = 1'b0;
    case (f.phase)
      FieldPrefix: begin
        if (kind == FieldRice) begin
          if (bin) begin
            next.ones = f.ones + 5'd1;
            if (next.ones == 5'd6) begin
              next.phase = FieldEscape;
              next.ones  = '0;
              next.base  = FieldW'(6) << param;
            end
          end else begin
            next.base = FieldW'(f.ones) << param;
            next.bits = 5'(param);
            next.phase = FieldSuffix;
            done = (param == '0);
          end
        end else begin
          if (bin) begin
            next.base = f.base + (FieldW'(1) << f.ones);
            next.ones = f.ones + 5'd1;
            error = (next.ones == 5'd6);
          end else begin
            next.bits = f.ones;
            next.phase = FieldSuffix;
            done = (f.ones == '0);
          end
        end
      end
      FieldEscape: begin
        if (bin) begin
          next.base = f.base + (FieldW'(1) << (5'(param) + 5'd1 + f.ones));
          next.ones = f.ones + 5'd1;
          error = (next.ones == 5'd15);
        end else begin
          next.bits  = 5'(param) + 5'd1 + f.ones;
          next.phase = FieldSuffix;
        end
      end
      default: begin
        next.value = {f.value[FieldW-2:0], bin};
        next.bits = f.bits - 5'd1;
        done = (f.bits == 5'd1);
      end
    endcase
    return {error, done, next};
  endfunction

  function automatic field_t field_start(input field_phase_e phase, input logic [4:0] bits);
    field_t f;
    f = '0;
    f.phase = phase;
    f.bits = bits;
    return f;
  endfunction

  // Stored levels of a shape, computed here because the shift amount must not wrap
  function automatic logic [10:0] stored_levels(input logic [2:0] log2w, input logic [2:0] log2h);
    logic [3:0] width_log;
    logic [3:0] height_log;
    width_log  = (log2w > 3'd5) ? 4'd5 : 4'(log2w);
    height_log = (log2h > 3'd5) ? 4'd5 : 4'(log2h);
    return 11'(1) << (width_log + height_log);
  endfunction

  // Shape of a raw header byte, as {lw - 2, lh - 2}
  function automatic logic [5:0] raw_shape(input logic [4:0] code);
    logic [2:0] w;
    logic [2:0] rest;
    w = '0;
    for (int k = 1; k <= 4; k++) begin
      if (code >= 5'(5 * k)) begin
        w = 3'(k);
      end
    end
    rest = 3'(code - 5'(5 * w));
    return {w, rest};
  endfunction

  function automatic dec_level_t make_level(input logic [3:0] n, input logic [2:0] gx,
                                            input logic [2:0] gy, input logic [15:0] magnitude,
                                            input logic negative, input logic [1:0] s);
    dec_level_t l;
    logic [3:0] yx;
    yx = scan_pos(n);
    l.x = {gx, yx[1:0]};
    l.y = {gy, yx[3:2]};
    l.level = negative ? 16'(-magnitude) : magnitude;
    l.state = s;
    return l;
  endfunction

endpackage
