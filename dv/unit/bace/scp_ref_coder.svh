// Reference arithmetic coder

class ref_coder;
  longint unsigned low;
  int unsigned range;
  int bits_left;
  longint unsigned buffered;
  int unsigned buffered_byte;
  longint unsigned bitpos;
  longint unsigned longest_carry_run;
  byte unsigned bytes[$];
  bit [7:0] bit_acc;
  int bit_count;

  function new();
    start();
  endfunction

  function void start();
    low = 0;
    range = 510;
    bits_left = 23;
    buffered = 0;
    buffered_byte = 8'hff;
    bitpos = 0;
    longest_carry_run = 0;
    bytes.delete();
    bit_acc   = 0;
    bit_count = 0;
  endfunction

  function void emit(int unsigned value);
    bytes.push_back(byte'(value & 8'hff));
  endfunction

  function void put_out();
    int unsigned lead;
    int unsigned carry;
    if (bits_left < 12) begin
      lead = int'(low >> (24 - bits_left));
      bits_left += 8;
      low &= 64'hffff_ffff >> bits_left;
      if (lead == 8'hff) begin
        buffered++;
      end else if (buffered > 0) begin
        carry = lead >> 8;
        if (carry != 0 && buffered > longest_carry_run) longest_carry_run = buffered;
        emit(buffered_byte + carry);
        repeat (buffered - 1) emit((8'hff + carry) & 8'hff);
        buffered = 1;
        buffered_byte = lead & 8'hff;
      end else begin
        buffered = 1;
        buffered_byte = lead;
      end
    end
  endfunction

  function int unsigned rlps_of(int unsigned prob);
    int unsigned q;
    q = (prob >> 14) != 0 ? 32767 - prob : prob;
    return (((range >> 5) * (q >> 9)) >> 1) + 4;
  endfunction

  function void context_bin(int unsigned prob, bit bin);
    int unsigned rlps;
    int n;
    bit mps;
    mps  = (prob >> 14) != 0;
    rlps = rlps_of(prob);
    range -= rlps;
    if (bin != mps) begin
      n = 0;
      while ((rlps << n) < 256) n++;
      low   = (low + range) << n;
      range = rlps << n;
      bits_left -= n;
      bitpos += n;
    end else if (range < 256) begin
      low <<= 1;
      range <<= 1;
      bits_left -= 1;
      bitpos += 1;
    end
    put_out();
  endfunction

  function void bypass_bin(bit bin);
    low <<= 1;
    if (bin) low += range;
    bits_left -= 1;
    bitpos += 1;
    put_out();
  endfunction

  function void terminate_bin(bit bin);
    range -= 2;
    if (bin) begin
      low += range;
      low <<= 7;
      range = 256;
      bits_left -= 7;
      bitpos += 7;
    end else if (range < 256) begin
      low <<= 1;
      range <<= 1;
      bits_left -= 1;
      bitpos += 1;
    end
    put_out();
  endfunction

  function void write_bit(bit value);
    bit_acc = {bit_acc[6:0], value};
    bit_count++;
    if (bit_count == 8) begin
      emit(bit_acc);
      bit_count = 0;
    end
  endfunction

  function void flush();
    int unsigned tail_bits;
    if ((low >> (32 - bits_left)) != 0) begin
      if (buffered > longest_carry_run) longest_carry_run = buffered;
      emit(buffered_byte + 1);
      repeat (buffered - 1) emit(8'h00);
      low -= 64'd1 << (32 - bits_left);
    end else begin
      if (buffered > 0) emit(buffered_byte);
      repeat (buffered - 1) emit(8'hff);
    end
    tail_bits = 24 - bits_left;
    for (int i = int'(tail_bits) - 1; i >= 0; i--) write_bit(bit'((low >> 8) >> i));
    write_bit(1'b1);
    while (bit_count != 0) write_bit(1'b0);
  endfunction

  // A carry would run into the pending 0xFF bytes if the upper part were taken
  function bit straddling();
    return (low < (64'd1 << (32 - bits_left))) && (low + range > (64'd1 << (32 - bits_left)));
  endfunction

  // Pick a bypass bin that keeps the interval across the carry boundary
  function bit straddle_bin();
    longint unsigned low0;
    longint unsigned boundary;
    low0 = low << 1;
    boundary = 64'd1 << (33 - bits_left);
    return !(low0 + range > boundary);
  endfunction

  function void code(coder_pkt_t pkt);
    if (pkt.ctx_valid) context_bin(pkt.prob, pkt.ctx_bin);
    for (int i = int'(pkt.byp_count) - 1; i >= 0; i--) bypass_bin(pkt.byp_bins[i]);
    if (pkt.term_valid) terminate_bin(pkt.term_bin);
    if (pkt.flush) flush();
  endfunction
endclass
