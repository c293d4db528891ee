// Residual sequencer unit testbench

module tb_scp_bin;
  import scp_pkg::*;

  localparam int unsigned ClockPeriod = 10;

  typedef enum int {
    BinCtx,
    BinBypass,
    BinTerm,
    BlockEnd
  } bin_kind_e;

  typedef struct {
    bin_kind_e kind;
    int        ctx;
    bit        value;
    bit        flush;
  } bin_t;

  typedef struct {
    int lw;
    int lh;
    int comp;
    bit row_start;
    bit ts;
    int hand;
    int qp;
    int level[32][32];
  } block_t;

  `include "scp_ref_coder.svh"

  // C model of the substream syntax, which gives each tile's bytes
  import "DPI-C" function void bin_model_start(
    input int quant,
    input int ts_on,
    input int start_qp,
    input int unsigned words[512]
  );
  import "DPI-C" function void bin_model_block(
    input int lw,
    input int lh,
    input int comp,
    input int row_start,
    input int qp,
    input int ts,
    input int level[1024]
  );
  import "DPI-C" function int bin_model_finish();
  import "DPI-C" function int bin_model_byte(input int index);

  // Context and coder reference, fed with the expected bins
  ref_coder coder;
  ctx_entry_t model_ctx[512];
  logic [31:0] table_words[512];
  byte unsigned expect_bytes[$];
  int expect_lengths[$];

  // Reference binarizer, written from the substream syntax
  bin_t expect_q[$];
  byte unsigned raw_expect[$];
  bit escape_flushed;
  int ref_prev_qp;
  int ref_quant;
  int seen_mid_group;
  int seen_pass3;
  int seen_hidden;
  int seen_escape;
  int seen_high_state;
  bit ref_ts_en;
  bit ref_lossless;
  int ref_rice;
  int ref_mt;
  int seen_ll_blocks;
  int seen_ll_rice[9];
  int seen_ll_escape[9];
  int seen_ll_bypass_wide;
  int seen_ll_full_scale;
  int seen_ll_lossy;
  int seen_ll_lossy_escape;
  int seen_ts_blocks;
  int seen_ts_mid_group;
  int seen_ts_pass2_cut;
  int seen_ts_gt9;
  int seen_ts_far_left;
  int seen_ts_inferred;
  bin_t hand_bins[7][$];
  int ts_percent;
  bit small_runs;
  int small_left;
  bit ll_raise;
  block_t directed_q[$];

  const
  int
  GroupIdx[32] = '{
      0,
      1,
      2,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      6,
      6,
      7,
      7,
      7,
      7,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      8,
      9,
      9,
      9,
      9,
      9,
      9,
      9,
      9
  };
  const int MinInGroup[10] = '{0, 1, 2, 3, 4, 6, 8, 12, 16, 24};
  const int Trans[4][2] = '{'{0, 2}, '{2, 0}, '{1, 3}, '{3, 1}};

  function automatic void put(bin_kind_e kind, int ctx, bit value, bit flush = 1'b0);
    bin_t b;
    b.kind  = kind;
    b.ctx   = ctx;
    b.value = value;
    b.flush = flush;
    expect_q.push_back(b);
  endfunction

  function automatic void put_bits(int value, int length);
    for (int i = length - 1; i >= 0; i--) put(BinBypass, 0, bit'((value >> i) & 1));
  endfunction

  function automatic void put_eg(int u, int k);
    while (u >= (1 << k)) begin
      put(BinBypass, 0, 1'b1);
      u -= 1 << k;
      k++;
    end
    put(BinBypass, 0, 1'b0);
    put_bits(u, k);
  endfunction

  function automatic void put_rice(int v, int m);
    if ((v >> m) < 6) begin
      for (int i = 0; i < (v >> m); i++) put(BinBypass, 0, 1'b1);
      put(BinBypass, 0, 1'b0);
      put_bits(v & ((1 << m) - 1), m);
    end else begin
      seen_escape++;
      if (ref_lossless) seen_ll_escape[m]++;
      for (int i = 0; i < 6; i++) put(BinBypass, 0, 1'b1);
      put_eg(v - (6 << m), m + 1);
    end
  endfunction

  // Compare the reference's residual bins with bins worked out by hand
  function automatic void check_hand(int hand, int first);
    int got;
    got = expect_q.size() - first;
    if (got != hand_bins[hand].size()) begin
      $display("ERROR: directed block %0d: reference has %0d residual bins, hand %0d", hand, got,
               hand_bins[hand].size());
      errors++;
      return;
    end
    foreach (hand_bins[hand][i]) begin
      bin_t r;
      bin_t h;
      r = expect_q[first+i];
      h = hand_bins[hand][i];
      if (r.kind != h.kind || r.value != h.value || (h.kind == BinCtx && r.ctx != h.ctx)) begin
        $display(
            "ERROR: directed block %0d bin %0d: reference kind %0d ctx %0d value %0d, hand %0d %0d %0d",
            hand, i, r.kind, r.ctx, r.value, h.kind, h.ctx, h.value);
        errors++;
        return;
      end
    end
  endfunction

  function automatic int rice_param(int v);
    if (v < 7) return 0;
    if (v < 14) return 1;
    if (v < 28) return 2;
    return 3;
  endfunction

  // Rice parameter of a lossless block at QP qp
  function automatic int lossless_rice(int k, int qp);
    int mt;
    mt = k - (((qp > 4) ? qp : 4) - 4) / 6;
    return (mt > 1) ? mt : 1;
  endfunction

  function automatic int abs_of(int v);
    return v < 0 ? -v : v;
  endfunction

  function automatic void ref_last_prefix(int base, int v, int dim, int log2_full, bit chroma);
    int prefix;
    int cmax;
    int off;
    int sh;
    prefix = GroupIdx[v];
    cmax   = GroupIdx[dim-1];
    if (chroma) begin
      off = 20;
      sh  = (log2_full - 2 < 2) ? log2_full - 2 : 2;
    end else begin
      off = (log2_full == 2) ? 0 : (log2_full == 3) ? 3 : (log2_full == 4) ? 6 :
          (log2_full == 5) ? 10 : 15;
      sh = (log2_full == 2) ? 0 : 1;
    end
    for (int i = 0; i < prefix; i++) put(BinCtx, base + off + (i >> sh), 1'b1);
    if (prefix < cmax) put(BinCtx, base + off + (prefix >> sh), 1'b0);
  endfunction

  function automatic int sign_of(int v);
    return (v > 0) ? 1 : (v < 0) ? -1 : 0;
  endfunction

  // Transform-skip groups, in ascending scan order
  function automatic void ref_ts(const ref block_t blk, input int ws, input int hs,
                                 input bit chroma);
    int gw;
    int gh;
    int group_x[64];
    int group_y[64];
    int pos_x[16];
    int pos_y[16];
    int groups;
    int count;
    int rem;
    bit bypass;
    bit any_flag;
    bit coded_group[8][8];
    int c3;
    int c1;
    gw = ws / 4;
    gh = hs / 4;
    groups = 0;
    for (int d = 0; d < gw + gh - 1; d++) begin
      for (int x = 0; x < gw; x++) begin
        if (d - x >= 0 && d - x < gh) begin
          group_x[groups] = x;
          group_y[groups] = d - x;
          groups++;
        end
      end
    end
    count = 0;
    for (int d = 0; d < 7; d++) begin
      for (int x = 0; x < 4; x++) begin
        if (d - x >= 0 && d - x < 4) begin
          pos_x[count] = x;
          pos_y[count] = d - x;
          count++;
        end
      end
    end
    c3 = chroma ? 3 : 0;
    c1 = chroma ? 1 : 0;
    rem = (7 * ws * hs) >> 2;
    bypass = 1'b0;
    any_flag = 1'b0;
    foreach (coded_group[i, j]) coded_group[i][j] = 0;
    seen_ts_blocks++;

    for (int g = 0; g < groups; g++) begin
      int gx;
      int gy;
      bit flag;
      int above_one  [ $];
      int bypass_list[ $];
      int flags_coded[16];
      bit ended_zero [16];
      gx   = group_x[g];
      gy   = group_y[g];
      flag = 1'b0;
      for (int n = 0; n < 16; n++) begin
        if (blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]] != 0) flag = 1'b1;
        if (ref_lossless && abs_of(blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]]) >= 32767) begin
          seen_ll_full_scale++;
        end
      end
      if (g == groups - 1 && !any_flag) begin
        seen_ts_inferred++;
      end else begin
        int inc;
        inc = 0;
        if (gx > 0 && coded_group[gx-1][gy]) inc++;
        if (gy > 0 && coded_group[gx][gy-1]) inc++;
        put(BinCtx, CTX_TS_CGF + c3 + inc, flag);
      end
      coded_group[gx][gy] = flag;
      any_flag |= flag;
      if (!flag) continue;

      // Pass 1
      for (int n = 0; n < 16; n++) begin
        int x;
        int y;
        int v;
        int a;
        int left;
        int above;
        int u;
        int sv;
        x = 4 * gx + pos_x[n];
        y = 4 * gy + pos_y[n];
        if (bypass || rem < 4) begin
          if (!bypass && n != 0) seen_ts_mid_group++;
          bypass = 1'b1;
          bypass_list.push_back(n);
          continue;
        end
        v = blk.level[y][x];
        a = abs_of(v);
        left = (x > 0) ? blk.level[y][x-1] : 0;
        above = (y > 0) ? blk.level[y-1][x] : 0;
        if (x > 0 && (x % 4) == 0 && y > 0 && left != 0) seen_ts_far_left++;
        u = int'(left != 0) + int'(above != 0);
        if ((left == 0 && above == 0) || sign_of(left) == -sign_of(above)) sv = 0;
        else if (left >= 0 && above >= 0) sv = 1;
        else sv = 2;
        put(BinCtx, CTX_TS_SIG + c3 + u, a != 0);
        rem--;
        if (a != 0) begin
          put(BinCtx, CTX_TS_SIGN + c3 + sv, v < 0);
          put(BinCtx, CTX_TS_GT1 + c3 + u, a > 1);
          rem -= 2;
          if (a > 1) begin
            put(BinCtx, CTX_TS_PAR + c1, (a - 2) & 1);
            rem--;
            above_one.push_back(n);
          end
        end
      end

      // Pass 2
      foreach (above_one[i]) begin
        int n;
        int a;
        n = above_one[i];
        a = abs_of(blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]]);
        flags_coded[n] = 0;
        ended_zero[n] = 1'b0;
        if (rem < 4) begin
          if (i != 0 && flags_coded[above_one[i-1]] != 0) seen_ts_pass2_cut++;
          continue;
        end
        for (int k = 0; k < 4; k++) begin
          int ctx;
          bit b;
          ctx = (k == 0) ? CTX_TS_GT3 : (k == 1) ? CTX_TS_GT5 : (k == 2) ? CTX_TS_GT7 : CTX_TS_GT9;
          b   = (a > 3 + 2 * k);
          put(BinCtx, ctx + c1, b);
          rem--;
          flags_coded[n]++;
          if (k == 3) seen_ts_gt9++;
          if (!b) begin
            ended_zero[n] = 1'b1;
            break;
          end
        end
      end

      // Pass 3
      foreach (above_one[i]) begin
        int n;
        int a;
        n = above_one[i];
        a = abs_of(blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]]);
        if (!ended_zero[n]) put_rice((a - 2 - 2 * flags_coded[n]) >> 1, ref_mt);
      end

      // Bypass pass
      foreach (bypass_list[i]) begin
        int v;
        v = blk.level[4*gy+pos_y[bypass_list[i]]][4*gx+pos_x[bypass_list[i]]];
        if (ref_mt > 1) seen_ll_bypass_wide++;
        put_rice(abs_of(v), ref_mt);
        if (v != 0) put(BinBypass, 0, v < 0);
      end
    end
  endfunction

  function automatic void ref_block(const ref block_t blk);
    int ws;
    int hs;
    int gw;
    int gh;
    int group_x[64];
    int group_y[64];
    int pos_x[16];
    int pos_y[16];
    int groups;
    int count;
    int last_s;
    int last_group;
    int last_n;
    int last_x;
    int last_y;
    int delta;
    bit chroma;
    bit cbf;
    int rem;
    int state;
    bit pass3;
    int part[32][32];
    bit coded_group[8][8];

    chroma = (blk.comp != 0);
    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
    gw = ws / 4;
    gh = hs / 4;

    // Diagonal scans of the group array and of a group
    groups = 0;
    for (int d = 0; d < gw + gh - 1; d++) begin
      for (int x = 0; x < gw; x++) begin
        if (d - x >= 0 && d - x < gh) begin
          group_x[groups] = x;
          group_y[groups] = d - x;
          groups++;
        end
      end
    end
    count = 0;
    for (int d = 0; d < 7; d++) begin
      for (int x = 0; x < 4; x++) begin
        if (d - x >= 0 && d - x < 4) begin
          pos_x[count] = x;
          pos_y[count] = d - x;
          count++;
        end
      end
    end

    last_s = -1;
    for (int s = 0; s < 16 * groups; s++) begin
      int x;
      int y;
      x = 4 * group_x[s/16] + pos_x[s%16];
      y = 4 * group_y[s/16] + pos_y[s%16];
      if (blk.level[y][x] != 0) last_s = s;
    end
    cbf = (last_s >= 0);

    put(BinTerm, 0, 1'b0);
    put(BinCtx, CTX_ROW_START, blk.row_start);
    put_bits(blk.lw - 2, 3);
    put_bits(blk.lh - 2, 3);
    put_bits(blk.comp, 2);
    delta = blk.qp - ref_prev_qp;
    ref_prev_qp = blk.qp;
    put(BinCtx, CTX_QP_DELTA, delta != 0);
    if (delta != 0) begin
      put(BinBypass, 0, delta < 0);
      put_eg(abs_of(delta) - 1, 0);
    end
    put(BinCtx, CTX_CBF + int'(chroma), cbf);
    if (cbf && ref_ts_en && !ref_lossless && blk.lw <= 5 && blk.lh <= 5) begin
      put(BinCtx, CTX_TS_FLAG + int'(chroma), blk.ts);
    end
    if (!cbf) begin
      put(BlockEnd, 0, 1'b0);
      return;
    end
    if (blk.ts || ref_lossless) begin
      int first;
      first  = expect_q.size();
      ref_mt = ref_lossless ? lossless_rice(ref_rice, blk.qp) : 1;
      if (ref_lossless) begin
        seen_ll_blocks++;
        seen_ll_rice[ref_mt]++;
      end
      ref_ts(blk, ws, hs, chroma);
      if (blk.hand >= 0) check_hand(blk.hand, first);
      put(BlockEnd, 0, 1'b0);
      return;
    end

    last_group = last_s / 16;
    last_n = last_s % 16;
    last_x = 4 * group_x[last_group] + pos_x[last_n];
    last_y = 4 * group_y[last_group] + pos_y[last_n];
    ref_last_prefix(CTX_LAST_X, last_x, ws, blk.lw, chroma);
    ref_last_prefix(CTX_LAST_Y, last_y, hs, blk.lh, chroma);
    if (GroupIdx[last_x] > 3) begin
      put_bits(last_x - MinInGroup[GroupIdx[last_x]], (GroupIdx[last_x] >> 1) - 1);
    end
    if (GroupIdx[last_y] > 3) begin
      put_bits(last_y - MinInGroup[GroupIdx[last_y]], (GroupIdx[last_y] >> 1) - 1);
    end

    rem   = (7 * ws * hs) >> 2;
    state = 0;
    pass3 = 1'b0;
    foreach (part[i, j]) part[i][j] = 0;
    foreach (coded_group[i, j]) coded_group[i][j] = 0;

    for (int g = last_group; g >= 0; g--) begin
      int gx;
      int gy;
      bit flag;
      int start;
      int pass1_list[$];
      int pass3_list[$];
      bit any_sig;
      int first_nz;
      int last_nz;
      gx   = group_x[g];
      gy   = group_y[g];
      flag = 1'b0;
      for (int n = 0; n < 16; n++) begin
        if (blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]] != 0) flag = 1'b1;
      end
      if (g > 0 && g < last_group) begin
        int inc;
        inc = 0;
        if (gx + 1 < gw && coded_group[gx+1][gy]) inc = 1;
        if (gy + 1 < gh && coded_group[gx][gy+1]) inc = 1;
        put(BinCtx, CTX_CGF + 2 * int'(chroma) + inc, flag);
      end else begin
        flag = 1'b1;
      end
      coded_group[gx][gy] = flag;
      if (!flag) begin
        if (ref_quant == QUANT_TCQ) begin
          for (int n = 0; n < 16; n++) state = Trans[state][0];
        end
        continue;
      end

      // Pass 1
      start   = (g == last_group) ? last_n : 15;
      any_sig = 1'b0;
      for (int n = start; n >= 0; n--) begin
        int x;
        int y;
        int a;
        int p;
        int z;
        int d;
        int o;
        bit sig;
        bit gt1;
        bit par;
        bit gt3;
        bit inferred;
        x = 4 * gx + pos_x[n];
        y = 4 * gy + pos_y[n];
        if (pass3 || rem < 4) begin
          if (!pass3 && n != start) seen_mid_group++;
          seen_pass3++;
          pass3 = 1'b1;
          pass3_list.push_back(n);
          continue;
        end
        a = abs_of(blk.level[y][x]);
        p = 0;
        z = 0;
        if (x + 1 < ws) begin
          p += part[y][x+1];
          z += int'(part[y][x+1] > 0);
        end
        if (x + 2 < ws) begin
          p += part[y][x+2];
          z += int'(part[y][x+2] > 0);
        end
        if (y + 1 < hs) begin
          p += part[y+1][x];
          z += int'(part[y+1][x] > 0);
        end
        if (y + 2 < hs) begin
          p += part[y+2][x];
          z += int'(part[y+2][x] > 0);
        end
        if (x + 1 < ws && y + 1 < hs) begin
          p += part[y+1][x+1];
          z += int'(part[y+1][x+1] > 0);
        end
        d = x + y;
        inferred = (g == last_group && n == last_n) ||
            (g > 0 && g < last_group && n == 0 && !any_sig);
        sig = (a != 0);
        if (!inferred) begin
          int t;
          int fs;
          int ctx;
          t = (state > 0) ? state - 1 : 0;
          if (state > 1) seen_high_state++;
          fs = ((1 + p) >> 1 > 3) ? 3 : (1 + p) >> 1;
          if (!chroma) ctx = CTX_SIG_LUMA + 12 * t + fs + ((d < 2) ? 8 : (d < 5) ? 4 : 0);
          else ctx = CTX_SIG_CHROMA + 8 * t + fs + ((d < 2) ? 4 : 0);
          put(BinCtx, ctx, sig);
          rem--;
        end
        any_sig |= sig;
        gt1 = (a > 1);
        par = 1'b0;
        gt3 = 1'b0;
        if (sig) begin
          if (g == last_group && n == last_n) begin
            o = 0;
          end else begin
            int fg;
            fg = (p - z > 4) ? 4 : p - z;
            if (!chroma) o = fg + ((d == 0) ? 16 : (d < 3) ? 11 : (d < 10) ? 6 : 1);
            else o = fg + ((d == 0) ? 6 : 1);
          end
          if (chroma) o += CTX_GTX_CHROMA;
          put(BinCtx, CTX_GT1 + o, gt1);
          rem--;
          if (gt1) begin
            par = bit'((a - 2) & 1);
            gt3 = (a > 3);
            put(BinCtx, CTX_PAR + o, par);
            put(BinCtx, CTX_GT3 + o, gt3);
            rem -= 2;
          end
        end
        part[y][x] = int'(sig) + int'(gt1) + int'(par) + 2 * int'(gt3);
        if (ref_quant == QUANT_TCQ) state = Trans[state][part[y][x]&1];
        if (gt3) pass1_list.push_back(n);
      end

      // Pass 2 and pass 3 use the full template sums
      foreach (pass1_list[i]) begin
        int n;
        int x;
        int y;
        int a_sum;
        n = pass1_list[i];
        x = 4 * gx + pos_x[n];
        y = 4 * gy + pos_y[n];
        a_sum = 0;
        if (x + 1 < ws) a_sum += abs_of(blk.level[y][x+1]);
        if (x + 2 < ws) a_sum += abs_of(blk.level[y][x+2]);
        if (y + 1 < hs) a_sum += abs_of(blk.level[y+1][x]);
        if (y + 2 < hs) a_sum += abs_of(blk.level[y+2][x]);
        if (x + 1 < ws && y + 1 < hs) a_sum += abs_of(blk.level[y+1][x+1]);
        put_rice((abs_of(blk.level[y][x]) - 4) >> 1, rice_param(a_sum - 20));
      end
      foreach (pass3_list[i]) begin
        int n;
        int x;
        int y;
        int a_sum;
        int a;
        int m;
        int pos0;
        n = pass3_list[i];
        x = 4 * gx + pos_x[n];
        y = 4 * gy + pos_y[n];
        a_sum = 0;
        if (x + 1 < ws) a_sum += abs_of(blk.level[y][x+1]);
        if (x + 2 < ws) a_sum += abs_of(blk.level[y][x+2]);
        if (y + 1 < hs) a_sum += abs_of(blk.level[y+1][x]);
        if (y + 2 < hs) a_sum += abs_of(blk.level[y+2][x]);
        if (x + 1 < ws && y + 1 < hs) a_sum += abs_of(blk.level[y+1][x+1]);
        a = abs_of(blk.level[y][x]);
        m = rice_param(a_sum);
        pos0 = ((state < 2) ? 1 : 2) << m;
        put_rice((a == 0) ? pos0 : (a <= pos0) ? a - 1 : a, m);
        if (ref_quant == QUANT_TCQ) state = Trans[state][a&1];
      end

      // Pass 4
      first_nz = -1;
      last_nz  = -1;
      for (int n = 0; n < 16; n++) begin
        if (blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]] != 0) begin
          if (first_nz < 0) first_nz = n;
          last_nz = n;
        end
      end
      for (int n = 15; n >= 0; n--) begin
        int v;
        v = blk.level[4*gy+pos_y[n]][4*gx+pos_x[n]];
        if (v == 0) continue;
        if (ref_quant == QUANT_SDH && last_nz - first_nz > 3 && n == first_nz) begin
          seen_hidden++;
          continue;
        end
        put(BinBypass, 0, v < 0);
      end
    end
    put(BlockEnd, 0, 1'b0);
  endfunction

  // DUT
  logic clk;
  logic rst_n;
  frame_cfg_t cfg;
  logic tile_start;
  tile_job_t tile_job;
  logic ctx_ready;
  logic pool_wr_valid;
  pool_wr_t pool_wr;
  logic pool_release_valid;
  logic [POOL_ADDR_W:0] pool_release_words;
  logic meta_valid;
  logic meta_ready;
  block_meta_t meta;
  logic pkt_valid;
  logic pkt_ready;
  bin_pkt_t pkt;
  logic retire_valid;
  retire_t retire;
  logic sub_done;
  logic [31:0] sub_len;
  logic sub_overflow;
  logic rpt_valid;
  logic rpt_ready;
  tile_report_t rpt;
  logic tile_done;
  logic escape;
  logic raw_valid;
  logic raw_ready;
  logic [7:0] raw_byte;
  logic raw_last;

  scp_bin u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .tile_start_i        (tile_start),
      .tile_job_i          (tile_job),
      .ctx_ready_i         (ctx_ready),
      .pool_wr_valid_i     (pool_wr_valid),
      .pool_wr_i           (pool_wr),
      .pool_release_valid_o(pool_release_valid),
      .pool_release_words_o(pool_release_words),
      .meta_valid_i        (meta_valid),
      .meta_ready_o        (meta_ready),
      .meta_i              (meta),
      .pkt_valid_o         (pkt_valid),
      .pkt_ready_i         (pkt_ready),
      .pkt_o               (pkt),
      .retire_valid_i      (retire_valid),
      .retire_i            (retire),
      .escape_o            (escape),
      .raw_valid_o         (raw_valid),
      .raw_ready_i         (raw_ready),
      .raw_byte_o          (raw_byte),
      .raw_last_o          (raw_last),
      .sub_done_i          (sub_done),
      .sub_len_i           (sub_len),
      .sub_overflow_i      (sub_overflow),
      .rpt_valid_o         (rpt_valid),
      .rpt_ready_i         (rpt_ready),
      .rpt_o               (rpt),
      .tile_done_o         (tile_done)
  );

  logic tbl_req;
  logic tbl_gnt;
  logic tbl_beat_valid;
  table_beat_t tbl_beat;
  logic cpkt_valid;
  logic cpkt_ready;
  coder_pkt_t cpkt;
  logic sub_valid;
  logic sub_ready;
  sub_bytes_t sub;
  logic [2:0] perf_bins;
  logic perf_eligible;
  ctx_entry_t [1:0] dec_entry;
  shadow_t shadow;
  logic shadow_merge;
  logic [LAG_SLOT_W-1:0] shadow_block;

  scp_ctx #(
      .DECODER(1'b0)
  ) u_ctx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .init_start_i    (tile_start),
      .init_done_o     (ctx_ready),
      .tbl_req_o       (tbl_req),
      .tbl_gnt_i       (tbl_gnt),
      .tbl_beat_valid_i(tbl_beat_valid),
      .tbl_beat_i      (tbl_beat),
      .pkt_valid_i     (pkt_valid),
      .pkt_ready_o     (pkt_ready),
      .pkt_i           (pkt),
      .cpkt_valid_o    (cpkt_valid),
      .cpkt_ready_i    (cpkt_ready),
      .cpkt_o          (cpkt),
      .dec_rd_en_i     ('0),
      .dec_rd_idx_i    ('0),
      .dec_rd_entry_o  (dec_entry),
      .dec_wr_en_i     (1'b0),
      .dec_wr_idx_i    ('0),
      .dec_wr_entry_i  ('0),
      .shadow_o        (shadow),
      .shadow_merge_i  (shadow_merge && !escape),
      .shadow_block_i  (shadow_block),
      .shadow_second_i (1'b0)
  );

  // Merge the rate shadow of every block in order, one a cycle after its retirement. The context
  // memory holds eight pending blocks, so the merges must keep up with the coder. As in the lane,
  // merges stop at a tail escape, whose raw headers retire blocks that never ended in the coder.
  int shadow_retired;
  int shadow_merged;

  always @(posedge clk) begin
    if (!rst_n || tile_start) begin
      shadow_retired <= 0;
      shadow_merged  <= 0;
      shadow_merge   <= 1'b0;
      shadow_block   <= '0;
    end else begin
      shadow_merge <= 1'b0;
      if (shadow_merged < shadow_retired && !escape) begin
        shadow_merge  <= 1'b1;
        shadow_block  <= LAG_SLOT_W'(shadow_merged);
        shadow_merged <= shadow_merged + 1;
      end
      if (retire_valid) shadow_retired <= shadow_retired + 1;
    end
  end

  scp_bace u_bace (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pkt_valid_i    (cpkt_valid),
      .pkt_ready_o    (cpkt_ready),
      .pkt_i          (cpkt),
      .sub_valid_o    (sub_valid),
      .sub_ready_i    (sub_ready),
      .sub_o          (sub),
      .escape_i       (escape),
      .raw_valid_i    (raw_valid),
      .raw_ready_o    (raw_ready),
      .raw_byte_i     (raw_byte),
      .raw_last_i     (raw_last),
      .retire_valid_o (retire_valid),
      .retire_o       (retire),
      .perf_bins_o    (perf_bins),
      .perf_eligible_o(perf_eligible),
      .perf_counted_o ()
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // Table copy, as the register block sends it
  initial begin
    tbl_gnt = 1'b0;
    tbl_beat_valid = 1'b0;
    tbl_beat = '0;
    forever begin
      @(negedge clk);
      if (tbl_req && !tbl_gnt && rst_n) begin
        tbl_gnt = 1'b1;
        for (int r = 0; r < 128; r++) begin
          tbl_beat.row = 7'(r);
          for (int j = 0; j < 4; j++) tbl_beat.entries[32*j+:32] = table_words[4*r+j];
          tbl_beat_valid = 1'b1;
          @(negedge clk);
        end
        tbl_beat_valid = 1'b0;
        tbl_gnt = 1'b0;
      end
    end
  end

  int unsigned seed;
  int ready_percent;
  int errors;
  int passed;
  int failed;
  int pool_free;
  int pool_written;
  int pool_released;
  longint unsigned ctx_bins;
  longint unsigned all_bins;
  longint unsigned packets;
  longint unsigned busy_cycles;
  bit flush_seen;
  bit tile_active;
  bit report_blocks;
  string block_names[$];
  longint unsigned cycle_now;
  longint unsigned last_end_cycle;
  int block_ctx_bins;
  int block_byp_bins;
  int ref_prev_qp_tb;

  function automatic int unsigned next_random();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  // Random level with mostly small values and rare extremes
  function automatic int random_level();
    int r;
    int a;
    r = int'(next_random() % 1000);
    if (r < 550) a = 1;
    else if (r < 800) a = 2 + int'(next_random() % 2);
    else if (r < 950) a = 4 + int'(next_random() % 17);
    else if (r < 995) a = 21 + int'(next_random() % 500);
    else a = 32767 - int'(next_random() % 3);
    if (next_random() % 2 == 0) begin
      if (a == 32767 && next_random() % 2 == 0) a = 32768;
      return -a;
    end
    return a;
  endfunction

  // Shapes, components and level densities
  function automatic void random_block(output block_t blk, input int density, input int style);
    int ws;
    int hs;
    int fill;
    blk.lw = 2 + int'(next_random() % 5);
    blk.lh = 2 + int'(next_random() % 5);
    // Runs of 2 to 12 blocks of 4x4 between blocks of any shape
    if (small_runs) begin
      if (small_left == 0) begin
        small_left = 2 + int'(next_random() % 11);
      end else begin
        small_left--;
        blk.lw = 2;
        blk.lh = 2;
      end
    end
    blk.comp = int'(next_random() % 3);
    blk.row_start = 1'(next_random());
    if (next_random() % 4 == 0) blk.qp = int'(next_random() % 64);
    else blk.qp = ref_prev_qp_tb + int'(next_random() % 5) - 2;
    if (blk.qp < 0) blk.qp = 0;
    if (blk.qp > 63) blk.qp = 63;

    // Lossless blocks are at most 32 a side, at QP 4 or, after a raise, at a step of 6 above it
    // or anywhere up to 63
    if (ref_lossless) begin
      blk.lw = 2 + int'(next_random() % 4);
      blk.lh = 2 + int'(next_random() % 4);
      blk.qp = 4;
      if (ll_raise) begin
        case (next_random() % 4)
          0: blk.qp = 4;
          1: blk.qp = 4 + 6 * int'(next_random() % 10);
          2: blk.qp = 4 + int'(next_random() % 60);
          default: blk.qp = ref_prev_qp_tb;
        endcase
      end
    end
    ref_prev_qp_tb = blk.qp;
    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
    blk.ts = 1'b0;
    blk.hand = -1;
    if (ref_ts_en && blk.lw <= 5 && blk.lh <= 5) blk.ts = int'(next_random() % 100) < ts_percent;
    if (ref_lossless) blk.ts = 1'b1;
    foreach (blk.level[i, j]) blk.level[i][j] = 0;
    fill = (style == 2) ? random_level() : 0;

    // Residual-like samples spread over 2^15 down to 2^4
    if (style == 3) begin
      int spread;
      spread = 32767 >> (next_random() % 12);
      for (int y = 0; y < hs; y++) begin
        for (int x = 0; x < ws; x++) begin
          if (int'(next_random() % 100) < density) begin
            blk.level[y][x] = int'(next_random() % (spread + 1));
            if (next_random() % 2 == 0) blk.level[y][x] = -blk.level[y][x];
          end
        end
      end
      return;
    end
    for (int y = 0; y < hs; y++) begin
      for (int x = 0; x < ws; x++) begin
        bit zero_group;
        zero_group = (style != 0) && (((x / 4 + y / 4) % 3) == 1);
        if (!zero_group && int'(next_random() % 100) < density) begin
          // Overlays repeat one value with a few others among it
          if (style == 2 && next_random() % 4 != 0) blk.level[y][x] = fill;
          else blk.level[y][x] = random_level();
        end
      end
    end
  endfunction

  // Stimulus changes on the falling edge, so a ready seen there holds at the
  // next rising edge
  task automatic offer_meta(block_meta_t m);
    @(negedge clk);
    meta_valid = 1'b1;
    meta = m;
    while (!meta_ready) @(negedge clk);
    @(negedge clk);
    meta_valid = 1'b0;
  endtask

  // Pool writes and metadata for one block, as the quantizer side sends them
  int words_sent;
  int wbound_override;

  // Bounds and cap of a directed cap-check tile. The bound of block edge_at is set once block
  // edge_at - 1 has retired, edge_margin bits above the room of the second form.
  int bound_plan[$];
  int dst_plan;
  int edge_at;
  int edge_margin;

  task automatic send_block(const ref block_t blk, input bit tile_last, input int base);
    int ws;
    int hs;
    int gw;
    int gh;
    int group_x[64];
    int group_y[64];
    int pos_x[16];
    int pos_y[16];
    int groups;
    int count;
    int last_s;
    block_meta_t m;
    ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
    hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
    gw = ws / 4;
    gh = hs / 4;
    groups = 0;
    for (int d = 0; d < gw + gh - 1; d++) begin
      for (int x = 0; x < gw; x++) begin
        if (d - x >= 0 && d - x < gh) begin
          group_x[groups] = x;
          group_y[groups] = d - x;
          groups++;
        end
      end
    end
    count = 0;
    for (int d = 0; d < 7; d++) begin
      for (int x = 0; x < 4; x++) begin
        if (d - x >= 0 && d - x < 4) begin
          pos_x[count] = x;
          pos_y[count] = d - x;
          count++;
        end
      end
    end
    last_s = -1;
    for (int s = 0; s < 16 * groups; s++) begin
      if (blk.level[4*group_y[s/16]+pos_y[s%16]][4*group_x[s/16]+pos_x[s%16]] != 0) last_s = s;
    end

    m = '0;
    m.hdr.log2w = 3'(blk.lw);
    m.hdr.log2h = 3'(blk.lh);
    m.hdr.comp = comp_e'(blk.comp);
    m.hdr.row_start = blk.row_start;
    m.hdr.ts = blk.ts;
    m.hdr.stored = 11'(ws * hs);
    m.wbound = WBOUND_W'(next_random() % 60000);
    if (wbound_override >= 0) m.wbound = WBOUND_W'(wbound_override);
    m.qp = QP_W'(blk.qp);
    m.cbf = (last_s >= 0);
    m.tile_last = tile_last;
    m.status = (next_random() % 16 == 0) ? tile_status_t'(1 << TS_READ_ERR) : '0;
    words_sent = 0;
    if (m.cbf && blk.ts) begin
      // Every group from the last down to 0, at the usual addresses. The
      // last-position fields and the group flags carry noise, which the
      // transform-skip path must ignore.
      m.last_group = GROUP_IDX_W'(next_random());
      m.last_n = 4'(next_random());
      m.last_x = POS_W'(next_random());
      m.last_y = POS_W'(next_random());
      m.cg_flags = {next_random(), next_random()};
      m.base = POOL_ADDR_W'(base);
      while (pool_free < groups) @(posedge clk);
      for (int g = groups - 1; g >= 0; g--) begin
        pool_wr_t w;
        w.addr = POOL_ADDR_W'(base + groups - 1 - g);
        for (int r = 0; r < 16; r++) begin
          w.levels[16*r+:16] = 16'(blk.level[4*group_y[g]+r/4][4*group_x[g]+r%4]);
        end
        @(negedge clk);
        pool_wr_valid = 1'b1;
        pool_wr = w;
        pool_free--;
        pool_written++;
      end
      words_sent = groups;
      @(negedge clk);
      pool_wr_valid = 1'b0;
    end else if (m.cbf) begin
      int g_last;
      g_last = last_s / 16;
      m.last_group = GROUP_IDX_W'(g_last);
      m.last_n = 4'(last_s % 16);
      m.last_x = POS_W'(4 * group_x[g_last] + pos_x[last_s%16]);
      m.last_y = POS_W'(4 * group_y[g_last] + pos_y[last_s%16]);
      m.base = POOL_ADDR_W'(base);

      // Wait for room, then write the groups in coding order
      while (pool_free < g_last + 1) @(posedge clk);
      for (int g = g_last; g >= 0; g--) begin
        pool_wr_t w;
        bit nonzero;
        w.addr  = POOL_ADDR_W'(base + g_last - g);
        nonzero = 1'b0;
        for (int r = 0; r < 16; r++) begin
          int v;
          v = blk.level[4*group_y[g]+r/4][4*group_x[g]+r%4];
          w.levels[16*r+:16] = 16'(v);
          if (v != 0) nonzero = 1'b1;
        end
        m.cg_flags[g] = nonzero;
        @(negedge clk);
        pool_wr_valid = 1'b1;
        pool_wr = w;
        pool_free--;
        pool_written++;
      end
      words_sent = g_last + 1;
      @(negedge clk);
      pool_wr_valid = 1'b0;
    end
    offer_meta(m);
  endtask

  task automatic send_empty_tile_meta();
    block_meta_t m;
    m = '0;
    m.no_block = 1'b1;
    m.tile_last = 1'b1;
    offer_meta(m);
  endtask

  // Run one tile and check its bins and report
  int write_base;
  int unsigned model_table[512];
  byte unsigned model_bytes[$];
  int model_length;
  int model_tiles;
  int model_skipped;

  function automatic void model_block(const ref block_t blk);
    int level[1024];
    foreach (level[i]) level[i] = blk.level[i/32][i%32];
    bin_model_block(blk.lw, blk.lh, blk.comp, int'(blk.row_start), blk.qp, int'(blk.ts), level);
  endfunction

  function automatic void hand_ctx(int hand, int ctx, bit value);
    bin_t b;
    b.kind  = BinCtx;
    b.ctx   = ctx;
    b.value = value;
    b.flush = 1'b0;
    hand_bins[hand].push_back(b);
  endfunction

  function automatic void hand_bypass(int hand, string bits);
    for (int i = 0; i < bits.len(); i++) begin
      bin_t b;
      b.kind  = BinBypass;
      b.ctx   = 0;
      b.value = (bits[i] == "1");
      b.flush = 1'b0;
      hand_bins[hand].push_back(b);
    end
  endfunction

  function automatic void directed_block(output block_t blk, input int hand, input int lw,
                                         input int lh, input int comp, input int qp);
    blk.lw = lw;
    blk.lh = lh;
    blk.comp = comp;
    blk.row_start = 1'b0;
    blk.ts = 1'b1;
    blk.hand = hand;
    blk.qp = qp;
    foreach (blk.level[i, j]) blk.level[i][j] = 0;
  endfunction

  // Four small transform-skip blocks whose residual bins were worked out by
  // hand from the syntax
  task automatic run_ts_directed();
    block_t blk;
    foreach (hand_bins[i]) hand_bins[i].delete();

    // Budget left for three sig bins of zero after the last level, so pass 2 codes nothing
    directed_block(blk, 0, 2, 2, 0, 30);
    blk.level[0][0] = 1;
    blk.level[0][2] = -3;
    blk.level[1][1] = 12;
    blk.level[3][3] = 2;
    directed_q.push_back(blk);
    hand_ctx(0, 60, 1);
    hand_ctx(0, 384, 0);
    hand_ctx(0, 390, 0);
    hand_ctx(0, 61, 0);
    hand_ctx(0, 61, 0);
    hand_ctx(0, 60, 0);
    hand_ctx(0, 60, 1);
    hand_ctx(0, 384, 0);
    hand_ctx(0, 390, 1);
    hand_ctx(0, 396, 0);
    hand_ctx(0, 60, 1);
    hand_ctx(0, 384, 1);
    hand_ctx(0, 390, 1);
    hand_ctx(0, 396, 1);
    hand_ctx(0, 60, 0);
    hand_ctx(0, 61, 0);
    hand_ctx(0, 62, 0);
    hand_ctx(0, 61, 0);
    for (int i = 0; i < 5; i++) hand_ctx(0, 60, 0);
    hand_ctx(0, 60, 1);
    hand_ctx(0, 384, 0);
    hand_ctx(0, 390, 1);
    hand_ctx(0, 396, 0);
    hand_bypass(0, "1101");
    hand_bypass(0, "00");
    hand_bypass(0, "00");

    // Chroma: gt3 and gt5 for the first level, all four flags for the second
    directed_block(blk, 1, 2, 2, 1, 31);
    blk.level[0][0] = -5;
    blk.level[0][1] = 10;
    directed_q.push_back(blk);
    hand_ctx(1, 63, 1);
    hand_ctx(1, 387, 1);
    hand_ctx(1, 393, 1);
    hand_ctx(1, 397, 1);
    hand_ctx(1, 64, 0);
    hand_ctx(1, 64, 1);
    hand_ctx(1, 389, 0);
    hand_ctx(1, 394, 1);
    hand_ctx(1, 397, 0);
    hand_ctx(1, 63, 0);
    hand_ctx(1, 64, 0);
    hand_ctx(1, 64, 0);
    for (int i = 0; i < 10; i++) hand_ctx(1, 63, 0);
    hand_ctx(1, 67, 1);
    hand_ctx(1, 399, 0);
    hand_ctx(1, 67, 1);
    hand_ctx(1, 399, 1);
    hand_ctx(1, 401, 1);
    hand_ctx(1, 403, 1);
    hand_bypass(1, "00");

    // Budget spent after seven positions, the other nine in the bypass pass
    directed_block(blk, 2, 2, 2, 0, 31);
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) blk.level[y][x] = 2;
    end
    directed_q.push_back(blk);
    hand_ctx(2, 60, 1);
    hand_ctx(2, 384, 0);
    hand_ctx(2, 390, 1);
    hand_ctx(2, 396, 0);
    for (int i = 0; i < 6; i++) begin
      hand_ctx(2, (i == 3) ? 62 : 61, 1);
      hand_ctx(2, 385, 0);
      hand_ctx(2, (i == 3) ? 392 : 391, 1);
      hand_ctx(2, 396, 0);
    end
    for (int i = 0; i < 7; i++) hand_bypass(2, "00");
    for (int i = 0; i < 9; i++) hand_bypass(2, "1000");

    // Two groups: a coded flag of 0, then the inferred last group
    directed_block(blk, 3, 3, 2, 0, 31);
    blk.level[0][4] = 1;
    directed_q.push_back(blk);
    hand_ctx(3, 224, 0);
    hand_ctx(3, 60, 1);
    hand_ctx(3, 384, 0);
    hand_ctx(3, 390, 0);
    hand_ctx(3, 61, 0);
    hand_ctx(3, 61, 0);
    for (int i = 0; i < 13; i++) hand_ctx(3, 60, 0);

    run_tile("ts_directed", 4, 0, 0, QUANT_UNIFORM, 30, 1'b1);
  endtask

  // Three lossless blocks at k = 8 whose residual bins were worked out by hand, at Rice
  // parameters 3, 2 and 8
  task automatic run_ll_directed();
    block_t blk;
    for (int i = 4; i < 7; i++) hand_bins[i].delete();

    // QP 34: budget spent after seven positions, pass 3 and the bypass pass in Rice 3
    directed_block(blk, 4, 2, 2, 0, 34);
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) blk.level[y][x] = 2;
    end
    directed_q.push_back(blk);
    hand_ctx(4, 60, 1);
    hand_ctx(4, 384, 0);
    hand_ctx(4, 390, 1);
    hand_ctx(4, 396, 0);
    for (int i = 0; i < 6; i++) begin
      hand_ctx(4, (i == 3) ? 62 : 61, 1);
      hand_ctx(4, 385, 0);
      hand_ctx(4, (i == 3) ? 392 : 391, 1);
      hand_ctx(4, 396, 0);
    end
    for (int i = 0; i < 7; i++) hand_bypass(4, "0000");
    for (int i = 0; i < 9; i++) hand_bypass(4, "00100");

    // QP 40, chroma: all four flags, then 495 in Rice 2 through the escape
    directed_block(blk, 5, 2, 2, 2, 40);
    blk.level[0][0] = 1000;
    directed_q.push_back(blk);
    hand_ctx(5, 63, 1);
    hand_ctx(5, 387, 0);
    hand_ctx(5, 393, 1);
    hand_ctx(5, 397, 0);
    hand_ctx(5, 64, 0);
    hand_ctx(5, 64, 0);
    for (int i = 0; i < 13; i++) hand_ctx(5, 63, 0);
    hand_ctx(5, 67, 1);
    hand_ctx(5, 399, 1);
    hand_ctx(5, 401, 1);
    hand_ctx(5, 403, 1);
    hand_bypass(5, "11111111111011011111");

    // QP 4: full-scale levels in Rice 8, escape in pass 3 and in the bypass pass
    directed_block(blk, 6, 2, 2, 0, 4);
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) blk.level[y][x] = 32767;
    end
    directed_q.push_back(blk);
    hand_ctx(6, 60, 1);
    hand_ctx(6, 384, 0);
    hand_ctx(6, 390, 1);
    hand_ctx(6, 396, 1);
    for (int i = 0; i < 6; i++) begin
      hand_ctx(6, (i == 3) ? 62 : 61, 1);
      hand_ctx(6, 385, 0);
      hand_ctx(6, (i == 3) ? 392 : 391, 1);
      hand_ctx(6, 396, 1);
    end
    for (int i = 0; i < 7; i++) hand_bypass(6, "111111111101101111111110");
    for (int i = 0; i < 9; i++) hand_bypass(6, "111111111110111011111111110");

    run_tile("ll_directed", 3, 0, 0, QUANT_LOSSLESS, 4, 1'b0, 8);
  endtask

  // Full-scale lossless blocks of every shape, samples at +-32767 in alternating signs and one
  // sample at -32768
  task automatic run_ll_full_scale(input string name, input int rice);
    block_t blk;
    for (int lw = 2; lw <= 5; lw++) begin
      for (int lh = 2; lh <= 5; lh++) begin
        directed_block(blk, -1, lw, lh, (lw + lh) % 3, 4);
        for (int y = 0; y < (1 << lh); y++) begin
          for (int x = 0; x < (1 << lw); x++) blk.level[y][x] = ((x + y) % 2 == 0) ? 32767 : -32767;
        end
        blk.level[(1<<lh)-1][(1<<lw)-1] = -32768;
        directed_q.push_back(blk);
      end
    end
    run_tile(name, 16, 0, 0, QUANT_LOSSLESS, 4, 1'b0, rice);
  endtask

  // Directed cap checks over twelve blocks: bounds of 300000 on blocks 3 to 5 and of 60000 on the
  // others, above the bits of any block here, and a cap of 160000 bytes. Block 6 then fails the
  // first form with any bound from 380000 up, while its second form has room for about 1270000.
  task automatic cap_plan(input int bound);
    bound_plan.delete();
    for (int k = 0; k < 12; k++) bound_plan.push_back((k >= 3 && k <= 5) ? 300000 : 60000);
    bound_plan[6] = bound;
    dst_plan = 160000;
  endtask

  task automatic cap_expect(input string name, input int fits, input int escapes,
                            input bit wait_seen, input int fits_before, input int escapes_before,
                            input int waits_before);
    if (cap_second_fits - fits_before < fits || cap_second_escapes - escapes_before != escapes ||
        (wait_seen && cap_second_waits == waits_before)) begin
      $display("ERROR: %s: %0d second checks fit and %0d escaped after %0d waiting cycles", name,
               cap_second_fits - fits_before, cap_second_escapes - escapes_before,
               cap_second_waits - waits_before);
      failed++;
    end
  endtask

  task automatic run_cap_directed();
    int fits_before;
    int escapes_before;
    int waits_before;

    // First form failed, second passes while block 5 is still in the coder
    fits_before = cap_second_fits;
    escapes_before = cap_second_escapes;
    waits_before = cap_second_waits;
    cap_plan(400000);
    run_tile("ll_second_form_fits", 12, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 3);
    cap_expect("ll_second_form_fits", 1, 0, 1'b1, fits_before, escapes_before, waits_before);

    // Second form exactly full, then the blocks after it pass their second forms
    fits_before = cap_second_fits;
    cap_plan(0);
    edge_at = 6;
    edge_margin = 0;
    run_tile("ll_second_form_edge", 12, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 5);
    cap_expect("ll_second_form_edge", 4, 0, 1'b0, fits_before, escapes_before, waits_before);

    // Second form one bit over
    fits_before = cap_second_fits;
    escapes_before = cap_second_escapes;
    edge_margin = 1;
    run_tile("ll_second_form_escapes", 12, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 5, 6);
    cap_expect("ll_second_form_escapes", 0, 1, 1'b0, fits_before, escapes_before, waits_before);

    // A lossy frame at the same edge escapes on the first form
    fits_before = cap_second_fits;
    escapes_before = cap_second_escapes;
    edge_margin = 0;
    run_tile("lossy_first_form_edge", 12, 40, 1, QUANT_UNIFORM, 20, 1'b0, 0, 6);
    cap_expect("lossy_first_form_edge", 0, 0, 1'b0, fits_before, escapes_before, waits_before);
    if (cap_second_fits != fits_before) begin
      $display("ERROR: lossy_first_form_edge: a second check in a lossy frame");
      failed++;
    end
    edge_at = -1;

    // Block 0 one bit over its first form, which its second form repeats
    fits_before = cap_second_fits;
    escapes_before = cap_second_escapes;
    bound_plan.delete();
    bound_plan.push_back(
        8 * 160000 - 8 * SLOT_PREFIX_BYTES - ESCAPE_BITS - 3 * RAW_HEADER_BITS + 1);
    dst_plan = 160000;
    run_tile("ll_first_block_escapes", 4, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 2, 0);
    cap_expect("ll_first_block_escapes", 0, 1, 1'b0, fits_before, escapes_before, waits_before);
    bound_plan.delete();
    dst_plan = 0;
  endtask

  task automatic run_tile(input string name, input int blocks, input int density, input int style,
                          input int quant, input int start_qp, input bit ts_en = 1'b0,
                          input int rice = 0, input int escape_at = -1);
    block_t blk;
    tile_report_t expected;
    int decoded;
    int coefs;
    int final_qp;
    int escaped;
    tile_status_t status;
    int length;
    int cycles;
    int errors_before;
    errors_before = errors;
    cfg.quant = quant_e'(quant);
    cfg.ts_en = ts_en;
    cfg.rice = (quant == QUANT_LOSSLESS) ? RICE_W'(rice) : RICE_W'(next_random());
    ref_ts_en = ts_en;
    ref_lossless = (quant == QUANT_LOSSLESS);
    ref_rice = rice;
    ref_quant = quant;
    ref_prev_qp = start_qp;
    ref_prev_qp_tb = start_qp;
    for (int i = 0; i < 512; i++) model_ctx[i] = ctx_from_table(table_words[i]);
    expect_q.delete();
    block_names.delete();
    last_end_cycle = cycle_now;
    flush_seen = 1'b0;
    tile_bytes_done = 1'b0;
    tile_active = 1'b0;
    decoded = 0;
    coefs = 0;
    final_qp = start_qp;
    escaped = 0;
    status = '0;

    // The C model on this branch has no lossless mode, so lossless tiles are checked against the
    // reference binarizer and coder here alone
    for (int i = 0; i < 512; i++) model_table[i] = table_words[i];
    if (!ref_lossless) bin_model_start(quant, int'(ts_en), start_qp, model_table);

    tile_job = '0;
    tile_job.tile = TILE_IDX_W'(next_random());
    tile_job.qp = QP_W'(start_qp);
    tile_job.block_count = 32'(blocks);
    tile_job.dst_bytes = 32'(next_random() % (1 << 28)) + (32'd1 << 28);

    // A tile that escapes has bounds of zero before the escape and a bound above its slot there
    if (escape_at >= 0) tile_job.dst_bytes = 32'd1 << 20;
    if (dst_plan > 0) tile_job.dst_bytes = 32'(dst_plan);
    raw_expect.delete();
    @(negedge clk);
    tile_start = 1'b1;
    @(negedge clk);
    tile_start = 1'b0;
    repeat (3) @(negedge clk);

    if (blocks == 0) begin
      send_empty_tile_meta();
    end
    for (int k = 0; k < blocks; k++) begin
      int ws;
      int hs;
      if (directed_q.size() != 0) begin
        blk = directed_q.pop_front();
        ref_prev_qp_tb = blk.qp;
      end else begin
        random_block(blk, density, style);
      end
      wbound_override = -1;
      if (escape_at >= 0) wbound_override = (k == escape_at) ? (1 << WBOUND_W) - 1 : 0;
      if (k < bound_plan.size()) wbound_override = bound_plan[k];
      if (k == edge_at) begin
        while (cap_retired() < k) @(posedge clk);
        wbound_override = int'(cap_room_second(k)) + edge_margin;
        $display("  %s: bound of block %0d set to %0d after P(%0d) = %0d", name, k,
                 wbound_override, k - 1, cap_bits(k - 1));
      end
      if (escape_at >= 0 && k >= escape_at) begin
        if (k == escape_at) put(BinTerm, 1, 1'b1, 1'b1);
        raw_expect.push_back({1'(blk.row_start), 2'(blk.comp), 5'(5 * (blk.lw - 2) + blk.lh - 2)});
        escaped++;
        status[TS_ESCAPED] = 1'b1;
        if (ref_lossless) status[TS_LOSSY] = 1'b1;
      end else begin
        ref_block(blk);
        if (!ref_lossless) model_block(blk);
        if (ref_lossless && blk.qp > 4) status[TS_LOSSY] = 1'b1;
        final_qp = blk.qp;
      end
      block_names.push_back($sformatf(
                            "%s block %0dx%0d %s",
                            blk.ts ? "ts" : "transform",
                            (blk.lw > 5) ? 32 : 1 << blk.lw,
                            (blk.lh > 5) ? 32 : 1 << blk.lh,
                            (blk.comp != 0) ? "chroma" : "luma"
                            ));
      ws = (blk.lw > 5) ? 32 : (1 << blk.lw);
      hs = (blk.lh > 5) ? 32 : (1 << blk.lh);
      decoded += 8 + 2 * ws * hs;
      coefs += ws * hs;
      send_block(blk, k == blocks - 1, write_base);
      status |= meta.status;
      write_base = (write_base + words_sent) % 128;
    end
    if (escape_at < 0) put(BinTerm, 0, 1'b1, 1'b1);
    wbound_override = -1;
    model_bytes.delete();
    model_length = 0;
    if (!ref_lossless) begin
      model_length = bin_model_finish();
      for (int i = 0; i < model_length; i++) model_bytes.push_back(byte'(bin_model_byte(i)));

      // The model's tile ends with the same terminating bin and flush as a tail escape
      foreach (raw_expect[i]) model_bytes.push_back(raw_expect[i]);
      model_length += raw_expect.size();
    end

    // Wait for the last byte, then answer as the packer would
    cycles = 0;
    while (!tile_bytes_done && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    length = last_tile_length;
    if (tile_bytes_done && ref_lossless) begin
      model_skipped++;
      if (status[TS_LOSSY]) seen_ll_lossy++;
      if (status[TS_LOSSY] && escaped != 0) seen_ll_lossy_escape++;
    end else if (tile_bytes_done) begin
      int first_diff;
      first_diff = -1;
      for (int k = 0; k < model_length; k++) begin
        if (first_diff < 0 && (k >= dut_tile_bytes.size() || dut_tile_bytes[k] != model_bytes[k])) begin
          first_diff = k;
        end
      end
      if (first_diff >= 0 || dut_tile_bytes.size() != model_length) begin
        $display("ERROR: %s: %0d tile bytes, the C model has %0d, first difference at %0d", name,
                 dut_tile_bytes.size(), model_length, first_diff);
        errors++;
      end else begin
        model_tiles++;
      end
    end
    repeat (5) @(negedge clk);
    sub_len = 32'(length);
    // The cap check keeps every tile inside its slot, so the packer never
    // reports an overflow here
    sub_overflow = 1'b0;
    sub_done = 1'b1;
    @(negedge clk);
    sub_done = 1'b0;

    expected = '0;
    expected.tile = tile_job.tile;
    expected.status = status;
    expected.bytes = 32'(length);
    expected.blocks = 32'(blocks);
    expected.decoded_bytes = 32'(decoded);
    expected.coef_count = 32'(coefs);
    expected.escaped = 32'(escaped);
    expected.first_qp = QP_W'(start_qp);
    expected.final_qp = QP_W'(final_qp);
    cycles = 0;
    while (!(rpt_valid && rpt_ready) && cycles < 1000) begin
      @(posedge clk);
      cycles++;
    end
    if (rpt !== expected) begin
      $display("ERROR: %s report differs (got, expected)", name);
      $display("  tile %0d %0d, status %h %h, bytes %0d %0d, blocks %0d %0d", rpt.tile,
               expected.tile, rpt.status, expected.status, rpt.bytes, expected.bytes, rpt.blocks,
               expected.blocks);
      $display("  decoded %0d %0d, coefs %0d %0d, qp %0d/%0d %0d/%0d", rpt.decoded_bytes,
               expected.decoded_bytes, rpt.coef_count, expected.coef_count, rpt.first_qp,
               rpt.final_qp, expected.first_qp, expected.final_qp);
      errors++;
    end
    @(posedge clk);
    if (expect_q.size() != 0) begin
      $display("ERROR: %s: %0d expected bins never came", name, expect_q.size());
      errors++;
    end
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  function automatic void code_bin(bin_t e);
    if (e.kind == BinCtx) begin
      coder.context_bin(ctx_prob(model_ctx[e.ctx].prob0, model_ctx[e.ctx].prob1), e.value);
      model_ctx[e.ctx] = ctx_update(model_ctx[e.ctx], e.value);
    end else if (e.kind == BinBypass) begin
      coder.bypass_bin(e.value);
    end else if (e.kind == BinTerm) begin
      coder.terminate_bin(e.value);
      if (e.flush) begin
        coder.flush();
        foreach (coder.bytes[i]) expect_bytes.push_back(coder.bytes[i]);

        expect_lengths.push_back(coder.bytes.size());
        escape_flushed = (e.ctx == 1);
        coder.start();
      end
    end
  endfunction

  // Compare packets with the reference bins
  function automatic void check_bin(bin_kind_e kind, int ctx, bit value, bit flush);
    bin_t e;
    if (expect_q.size() == 0) begin
      if (errors < 10) $display("ERROR: bin %0d with nothing expected", kind);
      errors++;
      return;
    end
    e = expect_q.pop_front();
    code_bin(e);
    if (e.kind != kind || e.value != value || (kind == BinCtx && e.ctx != ctx) ||
        (kind == BinTerm && e.flush != flush)) begin
      if (errors < 10) begin
        $display("ERROR: bin kind %0d ctx %0d value %0d, expected kind %0d ctx %0d value %0d",
                 kind, ctx, value, e.kind, e.ctx, e.value);
      end
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && pkt_valid && pkt_ready) begin
      packets++;
      if (pkt.term_valid && (pkt.ctx_valid || pkt.byp_count != 0)) begin
        $display("ERROR: terminate bin shares a packet");
        errors++;
      end
      if (pkt.ctx_valid) begin
        check_bin(BinCtx, int'(pkt.ctx_idx), pkt.ctx_bin, 1'b0);
        ctx_bins++;
        all_bins++;
        block_ctx_bins++;
      end
      block_byp_bins += int'(pkt.byp_count);
      for (int i = int'(pkt.byp_count) - 1; i >= 0; i--) begin
        check_bin(BinBypass, 0, pkt.byp_bins[i], 1'b0);
        all_bins++;
      end
      if (pkt.term_valid) begin
        check_bin(BinTerm, 0, pkt.term_bin, pkt.flush);
        all_bins++;
      end
      if (pkt.flush) flush_seen <= 1'b1;
      if (expect_q.size() != 0 && expect_q[0].kind == BlockEnd) begin
        void'(expect_q.pop_front());
        if (!pkt.block_end) begin
          $display("ERROR: block end missing");
          errors++;
        end
        // Cycles from the end of the block before, with its header
        if (report_blocks && block_names.size() != 0) begin
          $display("  %s: %0d context-coded and %0d bypass bins in %0d cycles", block_names[0],
                   block_ctx_bins, block_byp_bins, cycle_now - last_end_cycle);
        end
        if (block_names.size() != 0) void'(block_names.pop_front());
        last_end_cycle = cycle_now;
        block_ctx_bins = 0;
        block_byp_bins = 0;
      end else if (pkt.block_end) begin
        $display("ERROR: block end on a packet inside a block");
        errors++;
      end
    end
    cycle_now++;
    sub_ready <= (next_random() % 100) < ready_percent;
    rpt_ready <= (next_random() % 4) != 0;
    if (rst_n && pkt_valid) tile_active <= 1'b1;
    if (rst_n && (pkt_valid || tile_active) && !flush_seen) busy_cycles++;
  end

  // Compare the coded bytes with the reference coder
  byte unsigned got_bytes[$];
  byte unsigned dut_tile_bytes[$];
  int tiles_coded;
  int last_tile_length;
  bit tile_bytes_done;

  always @(posedge clk) begin
    if (rst_n && sub_valid && sub_ready) begin
      for (int j = 0; j < int'(sub.count); j++) got_bytes.push_back(sub.data[8*j+:8]);
      if (sub.tile_end) begin
        int length;
        int first_diff;
        byte unsigned tile_expect[$];
        length = (expect_lengths.size() != 0) ? expect_lengths.pop_front() : -1;
        first_diff = -1;

        // The raw headers follow the tail escape's flush. They are taken at the tile end,
        // because the stimulus is still sending the blocks when the flush is checked.
        if (escape_flushed) begin
          foreach (raw_expect[i]) expect_bytes.push_back(raw_expect[i]);
          length += raw_expect.size();
          escape_flushed = 1'b0;
        end
        for (int k = 0; k < length; k++) begin
          if (first_diff < 0 && (k >= got_bytes.size() || got_bytes[k] != expect_bytes[0])) begin
            first_diff = k;
          end
          tile_expect.push_back(expect_bytes.pop_front());
        end
        if (first_diff >= 0 || got_bytes.size() != length) begin
          string got_tail;
          string expect_tail;
          $display("ERROR: tile bytes: got %0d, expected %0d, first difference at %0d",
                   got_bytes.size(), length, first_diff);

          // Show the last bytes of both
          got_tail = "";
          expect_tail = "";
          for (int k = got_bytes.size() - 12; k < got_bytes.size(); k++) begin
            if (k >= 0) got_tail = {got_tail, $sformatf(" %02x", got_bytes[k])};
          end
          for (int k = tile_expect.size() - 12; k < tile_expect.size(); k++) begin
            if (k >= 0) expect_tail = {expect_tail, $sformatf(" %02x", tile_expect[k])};
          end
          $display("  last bytes:%s, expected:%s", got_tail, expect_tail);
          errors++;
        end
        tiles_coded++;
        dut_tile_bytes = got_bytes;
        last_tile_length <= got_bytes.size();
        tile_bytes_done  <= 1'b1;
        got_bytes.delete();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pool_release_valid) begin
      pool_free += int'(pool_release_words);
      pool_released += int'(pool_release_words);
    end
  end

  // Room of the cap check by the rule: C - 32 - 8 (K - 1 - k) - P(k-4) - W(k-3) - W(k-2) - W(k-1),
  // compared at every check with the room that the design holds for the bound of block k, and its
  // verdict with W(k) against that room. In a lossless frame a block that fails is checked again
  // once block k - 1 has retired, with the room C - 32 - 8 (K - 1 - k) - P(k-1), and only that
  // check is reported. The lag d(k) of the quantizer is followed for cover only.
  int unsigned cap_stored[$];
  longint unsigned cap_wbound[$];
  longint unsigned cap_position[$];
  int cap_popped;
  int cap_lag;
  bit cap_escaped;
  int cap_checks;
  int cap_popped_checks;
  int cap_deep_checks;
  int cap_early_checks;
  int cap_most_pending;
  int cap_lag_seen[5];
  int cap_second_fits;
  int cap_second_escapes;
  int cap_second_waits;
  int cap_second_checked;

  function automatic int cap_next_lag(int k, int previous);
    longint unsigned sum;
    int fit;
    sum = 0;
    fit = 8;
    for (int d = 1; d <= 8; d++) begin
      sum += (k - d + 1 >= 0) ? longint'(cap_stored[k-d+1]) : 128;
      if (d >= 4 && sum >= 128 && fit == 8) fit = d;
    end
    return (fit > previous - 1) ? fit : previous - 1;
  endfunction

  function automatic longint cap_room(int k);
    longint room;
    room = 8 * longint'(tile_job.dst_bytes) - 8 * SLOT_PREFIX_BYTES - ESCAPE_BITS;
    room -= RAW_HEADER_BITS * (longint'(tile_job.block_count) - 1 - k);
    if (k >= 4) room -= longint'(cap_position[k-4]);
    for (int j = k - 3; j < k; j++) begin
      if (j >= 0) room -= longint'(cap_wbound[j]);
    end
    return room;
  endfunction

  function automatic int cap_retired();
    return cap_position.size();
  endfunction

  function automatic longint cap_bits(int j);
    return (j >= 0) ? longint'(cap_position[j]) : 0;
  endfunction

  function automatic longint cap_room_second(int k);
    longint room;
    room = 8 * longint'(tile_job.dst_bytes) - 8 * SLOT_PREFIX_BYTES - ESCAPE_BITS;
    room -= RAW_HEADER_BITS * (longint'(tile_job.block_count) - 1 - k);
    if (k >= 1) room -= longint'(cap_position[k-1]);
    return room;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || tile_start) begin
      cap_stored.delete();
      cap_wbound.delete();
      cap_position.delete();
      cap_popped = 0;
      cap_lag = 4;
      cap_escaped = 1'b0;
    end else begin
      // Check the head, block k, once block k - 4 has retired in an earlier cycle, or block k - 1
      // for the second form
      if (u_dut.u_block.u_cap.check_valid_o && !cap_escaped && !escape) begin
        longint room;
        bit fits;
        bit second;
        cap_checks++;
        second = 1'b0;
        if (cap_wbound.size() > cap_popped) begin
          second = ref_lossless && longint'(cap_wbound[cap_popped]) > cap_room(cap_popped);
        end
        if (cap_popped >= 4 && cap_position.size() <= cap_popped - 4) begin
          if (errors < 10) begin
            $display("ERROR: cap check of block %0d with %0d blocks retired, before block %0d",
                     cap_popped, cap_position.size(), cap_popped - 4);
          end
          errors++;
        end else if (cap_wbound.size() <= cap_popped) begin
          if (errors < 10) begin
            $display("ERROR: cap check of block %0d before its metadata arrived", cap_popped);
          end
          errors++;
        end else if (second && cap_position.size() < cap_popped) begin
          if (errors < 10) begin
            $display("ERROR: second cap check of block %0d with %0d blocks retired", cap_popped,
                     cap_position.size());
          end
          errors++;
        end else begin
          room = second ? cap_room_second(cap_popped) : cap_room(cap_popped);
          fits = longint'(cap_wbound[cap_popped]) <= room;
          if (room != longint'(u_dut.u_block.u_cap.room_q) || fits != u_dut.u_block.u_cap.fits_o) begin
            if (errors < 10) begin
              $display(
                  "ERROR: cap check of block %0d: room %0d, fits %0d, expected room %0d, fits %0d",
                  cap_popped, longint'(u_dut.u_block.u_cap.room_q), u_dut.u_block.u_cap.fits_o,
                  room, fits);
            end
            errors++;
          end
        end
      end

      // Count the second checks that decide, and the cycles that heads wait for them
      if (u_dut.cap_pop && !cap_escaped && !escape && u_dut.u_block.u_cap.second_q) begin
        if (u_dut.u_block.u_cap.fits_o) cap_second_fits++;
        else cap_second_escapes++;
        if (u_dut.u_block.u_cap.check_bounds_kept_q) cap_second_checked++;
      end
      if (u_dut.u_block.u_cap.second_q && !u_dut.u_block.u_cap.position_ready && !cap_escaped &&
          !escape) begin
        cap_second_waits++;
      end

      // Count the blocks started and not yet retired while a head waits
      if (u_dut.u_block.u_cap.head_valid_i && !cap_escaped &&
          cap_popped - cap_position.size() > cap_most_pending) begin
        cap_most_pending = cap_popped - cap_position.size();
      end

      // Count the checks that decide, by the quantizer's lag of their block
      if (u_dut.cap_pop && !cap_escaped && !escape) begin
        cap_lag = cap_next_lag(cap_popped, cap_lag);
        cap_popped_checks++;
        cap_lag_seen[cap_lag-4]++;
        if (cap_popped >= 8 && cap_lag == 8) cap_deep_checks++;
        if (cap_popped >= 4 && cap_position.size() <= cap_popped - 3) cap_early_checks++;
        if (!u_dut.u_block.u_cap.fits_o) cap_escaped = 1'b1;
        cap_popped++;
      end
      if (meta_valid && meta_ready && !meta.no_block) begin
        cap_stored.push_back(int'(meta.hdr.stored));
        cap_wbound.push_back(longint'(meta.wbound));
      end
      if (retire_valid) cap_position.push_back(longint'(retire.bitpos));
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h2468_ace1;
    if (seed == 0) seed = 1;
    coder = new();
    tiles_coded = 0;
    for (int i = 0; i < 512; i++) begin
      table_words[i] = next_random();
      table_words[i][14:0] = 15'(next_random() % 32768);
    end
    cfg = '0;
    tile_start = 1'b0;
    tile_job = '0;
    pool_wr_valid = 1'b0;
    pool_wr = '0;
    meta_valid = 1'b0;
    meta = '0;
    sub_done = 1'b0;
    sub_len = '0;
    sub_overflow = 1'b0;
    ready_percent = 100;
    seen_mid_group = 0;
    seen_pass3 = 0;
    seen_hidden = 0;
    seen_escape = 0;
    seen_high_state = 0;
    seen_ts_blocks = 0;
    seen_ll_blocks = 0;
    seen_ll_rice = '{default: 0};
    seen_ll_escape = '{default: 0};
    seen_ll_bypass_wide = 0;
    seen_ll_full_scale = 0;
    seen_ll_lossy = 0;
    seen_ll_lossy_escape = 0;
    wbound_override = -1;
    escape_flushed = 1'b0;
    ll_raise = 1'b0;
    ref_lossless = 1'b0;
    ref_rice = 0;
    ref_mt = 1;
    seen_ts_mid_group = 0;
    seen_ts_pass2_cut = 0;
    seen_ts_gt9 = 0;
    seen_ts_far_left = 0;
    seen_ts_inferred = 0;
    ts_percent = 0;
    small_runs = 1'b0;
    small_left = 0;
    cap_checks = 0;
    cap_popped_checks = 0;
    cap_deep_checks = 0;
    cap_early_checks = 0;
    cap_most_pending = 0;
    cap_lag_seen = '{default: 0};
    cap_second_fits = 0;
    cap_second_escapes = 0;
    cap_second_waits = 0;
    cap_second_checked = 0;
    bound_plan.delete();
    dst_plan = 0;
    edge_at = -1;
    edge_margin = 0;
    ref_ts_en = 1'b0;
    report_blocks = 1'b0;
    cycle_now = 0;
    last_end_cycle = 0;
    block_ctx_bins = 0;
    block_byp_bins = 0;
    errors = 0;
    model_tiles = 0;
    model_skipped = 0;
    passed = 0;
    failed = 0;
    pool_free = POOL_WORDS;
    pool_written = 0;
    pool_released = 0;
    write_base = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_tile("empty_tile", 0, 0, 0, QUANT_UNIFORM, 30);
    run_tile("zero_blocks", 6, 0, 0, QUANT_UNIFORM, 12);
    run_tile("sparse_uniform", 20, 10, 0, QUANT_UNIFORM, 24);
    run_tile("uncoded_groups", 20, 40, 1, QUANT_UNIFORM, 40);
    ready_percent = 50;
    run_tile("sign_hiding", 20, 30, 1, QUANT_SDH, 24);
    run_tile("tcq_states", 20, 50, 0, QUANT_TCQ, 5);
    run_tile("budget_mid_group", 12, 100, 0, QUANT_UNIFORM, 4);
    run_tile("budget_tcq", 12, 95, 0, QUANT_TCQ, 4);
    ready_percent = 100;
    busy_cycles = 0;
    all_bins = 0;
    ctx_bins = 0;
    packets = 0;
    run_tile("dense_throughput", 16, 70, 0, QUANT_UNIFORM, 4);
    small_runs = 1'b1;
    run_tile("small_blocks", 40, 50, 0, QUANT_UNIFORM, 20);
    run_tile("small_blocks_tcq", 40, 50, 0, QUANT_TCQ, 20);
    small_runs = 1'b0;
    $display("%0d bins in %0d packets over %0d cycles, %0d.%02d bins a cycle", all_bins, packets,
             busy_cycles, all_bins / busy_cycles, (all_bins * 100 / busy_cycles) % 100);

    $display("covered: %0d budget ends inside a group, %0d pass-3 levels, %0d hidden signs",
             seen_mid_group, seen_pass3, seen_hidden);
    $display("covered: %0d escape codes, %0d sig bins in TCQ states 2 and 3", seen_escape,
             seen_high_state);
    if (seen_mid_group == 0 || seen_hidden == 0 || seen_escape == 0 || seen_high_state == 0) begin
      $display("ERROR: a corner case was not reached");
      failed++;
    end

    // Reset in the middle of a tile, then a tile that starts on the first
    // cycle after reset
    fork
      run_tile("interrupted", 30, 60, 0, QUANT_UNIFORM, 20);
    join_none
    repeat (700) @(posedge clk);
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    tile_start = 1'b0;
    pool_wr_valid = 1'b0;
    meta_valid = 1'b0;
    sub_done = 1'b0;
    expect_q.delete();
    expect_bytes.delete();
    escape_flushed = 1'b0;
    expect_lengths.delete();
    got_bytes.delete();
    coder.start();
    pool_free = POOL_WORDS;
    pool_written = 0;
    pool_released = 0;
    write_base = 0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    ready_percent = 70;
    run_tile("after_reset", 10, 40, 1, QUANT_SDH, 33);

    // Transform skip
    run_ts_directed();
    ts_percent = 0;
    run_tile("ts_enabled_unused", 10, 40, 1, QUANT_UNIFORM, 20, 1'b1);
    ts_percent = 60;
    run_tile("ts_mixed", 24, 40, 1, QUANT_UNIFORM, 26, 1'b1);
    ready_percent = 50;
    run_tile("ts_sign_hiding", 20, 30, 1, QUANT_SDH, 24, 1'b1);
    run_tile("ts_tcq", 20, 50, 0, QUANT_TCQ, 5, 1'b1);
    ts_percent = 90;
    run_tile("ts_overlay", 16, 60, 2, QUANT_UNIFORM, 8, 1'b1);
    run_tile("ts_budget", 12, 100, 0, QUANT_UNIFORM, 4, 1'b1);
    run_tile("ts_sparse", 20, 8, 0, QUANT_UNIFORM, 40, 1'b1);
    ready_percent = 100;
    ts_percent = 100;
    busy_cycles = 0;
    all_bins = 0;
    ctx_bins = 0;
    packets = 0;
    report_blocks = 1'b1;
    run_tile("ts_throughput", 16, 70, 0, QUANT_UNIFORM, 4, 1'b1);
    report_blocks = 1'b0;
    $display("%0d bins (%0d context-coded) in %0d packets over %0d cycles, %0d.%02d bins a cycle",
             all_bins, ctx_bins, packets, busy_cycles, all_bins / busy_cycles,
             (all_bins * 100 / busy_cycles) % 100);
    $display(
        "covered: %0d transform-skip blocks, %0d budget ends inside a group, %0d cut pass-2 runs",
        seen_ts_blocks, seen_ts_mid_group, seen_ts_pass2_cut);
    $display(
        "covered: %0d gt9 flags, %0d inferred last groups, %0d left neighbours in another group",
        seen_ts_gt9, seen_ts_inferred, seen_ts_far_left);
    if (seen_ts_mid_group == 0 || seen_ts_pass2_cut == 0 || seen_ts_gt9 == 0 ||
        seen_ts_inferred == 0 || seen_ts_far_left == 0) begin
      $display("ERROR: a transform-skip corner case was not reached");
      failed++;
    end

    // Lossless frames
    run_ll_directed();
    ready_percent = 60;
    run_tile("ll_k1_escape", 10, 100, 3, QUANT_LOSSLESS, 4, 1'b0, 1);
    run_tile("ll_k8_escape", 10, 100, 3, QUANT_LOSSLESS, 4, 1'b1, 8);
    ll_raise = 1'b1;
    for (int k = 1; k <= 8; k++) begin
      run_tile($sformatf("ll_raised_k%0d", k), 12, 80, 3, QUANT_LOSSLESS, 4, 1'(k % 2), k);
    end
    run_tile("ll_sparse", 20, 8, 0, QUANT_LOSSLESS, 4, 1'b0, 4);
    run_tile("ll_overlay", 16, 60, 2, QUANT_LOSSLESS, 4, 1'b1, 2);
    ll_raise = 1'b0;
    run_tile("ll_uncoded_groups", 16, 40, 1, QUANT_LOSSLESS, 4, 1'b0, 5);
    run_tile("ll_escape", 12, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 6, 5);
    run_tile("ll_escape_first", 4, 60, 3, QUANT_LOSSLESS, 4, 1'b0, 2, 0);
    run_ll_full_scale("ll_full_scale_k1", 1);
    run_ll_full_scale("ll_full_scale_k8", 8);
    run_cap_directed();
    ready_percent = 100;
    busy_cycles = 0;
    all_bins = 0;
    ctx_bins = 0;
    packets = 0;
    report_blocks = 1'b1;
    run_tile("ll_throughput", 16, 100, 3, QUANT_LOSSLESS, 4, 1'b0, 3);
    report_blocks = 1'b0;
    $display("%0d bins (%0d context-coded) in %0d packets over %0d cycles, %0d.%02d bins a cycle",
             all_bins, ctx_bins, packets, busy_cycles, all_bins / busy_cycles,
             (all_bins * 100 / busy_cycles) % 100);
    $display(
        "covered: %0d lossless blocks, by Rice parameter 1 to 8: %0d %0d %0d %0d %0d %0d %0d %0d",
        seen_ll_blocks, seen_ll_rice[1], seen_ll_rice[2], seen_ll_rice[3], seen_ll_rice[4],
        seen_ll_rice[5], seen_ll_rice[6], seen_ll_rice[7], seen_ll_rice[8]);
    $display(
        "covered: lossless escape codes by Rice parameter 1 to 8: %0d %0d %0d %0d %0d %0d %0d %0d",
        seen_ll_escape[1], seen_ll_escape[2], seen_ll_escape[3], seen_ll_escape[4],
        seen_ll_escape[5], seen_ll_escape[6], seen_ll_escape[7], seen_ll_escape[8]);
    $display(
        "covered: %0d bypass-pass levels above Rice 1, %0d full-scale levels, %0d lossy tiles, %0d by escape",
        seen_ll_bypass_wide, seen_ll_full_scale, seen_ll_lossy, seen_ll_lossy_escape);
    begin
      bit missed;
      missed = seen_ll_bypass_wide == 0 || seen_ll_full_scale == 0 || seen_ll_lossy == 0 ||
          seen_ll_lossy_escape == 0 ||
          seen_ll_escape[1] == 0 || seen_ll_escape[8] == 0;
      for (int m = 1; m <= 8; m++) missed |= (seen_ll_rice[m] == 0);
      if (missed) begin
        $display("ERROR: a lossless corner case was not reached");
        failed++;
      end
    end

    $display(
        "%0d cycles of cap checks, %0d blocks popped, under quantizer lags 4 to 8: %0d %0d %0d %0d %0d",
        cap_checks, cap_popped_checks, cap_lag_seen[0], cap_lag_seen[1], cap_lag_seen[2],
        cap_lag_seen[3], cap_lag_seen[4]);
    $display("%0d checks at quantizer lag 8 from block 8 on, %0d made before block k - 3 retired",
             cap_deep_checks, cap_early_checks);
    $display("at most %0d blocks started and not retired behind a head", cap_most_pending);
    $display(
        "second cap checks: %0d fit, %0d escaped, %0d with every bound kept, %0d cycles waited",
        cap_second_fits, cap_second_escapes, cap_second_checked, cap_second_waits);
    if (cap_second_checked == 0) begin
      $display("ERROR: no second cap check ran with every bound of its tile kept");
      failed++;
    end
    if (cap_popped_checks == 0 || cap_deep_checks == 0) begin
      $display("ERROR: the cap check never ran on a block of quantizer lag 8");
      failed++;
    end

    repeat (20) @(posedge clk);
    if (pool_written != pool_released) begin
      $display("ERROR: %0d pool words written, %0d released", pool_written, pool_released);
      failed++;
    end
    $display("%0d tiles coded to bytes, %0d of them equal to the C model's", tiles_coded,
             model_tiles);
    $display("%0d lossless tiles compared with the reference coder only", model_skipped);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scp_bin unit test failed");
    $finish;
  end

endmodule
