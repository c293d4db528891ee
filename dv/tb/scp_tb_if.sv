// Testbench bus and knobs

interface scp_tb_if;

  localparam int unsigned MaxLanes = 8;
  localparam int unsigned MaxErrorRanges = 4;

  logic clk;
  logic rst_n;

  // APB and interrupt
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [12:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // Memory behaviour
  int unsigned min_latency = 1;
  int unsigned max_latency = 150;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 20;
  int unsigned error_ranges = 0;
  longint unsigned error_low[MaxErrorRanges];
  longint unsigned error_high[MaxErrorRanges];
  bit error_on_read[MaxErrorRanges];
  bit error_on_write[MaxErrorRanges];
  // Read errors on the beats that overlap a range rather than on whole bursts
  bit error_per_beat = 1'b0;

  // Read bursts that overlap the hold range return hold_cycles late
  longint unsigned hold_low = 0;
  longint unsigned hold_high = 0;
  int unsigned hold_cycles = 0;

  // Write side held off in long stretches, and write responses delayed
  int unsigned write_hold_cycles = 0;
  int unsigned write_open_cycles = 0;
  int unsigned write_response_delay = 0;

  // Write error responses, and the first write address issued to the watched record
  longint unsigned record_watch;
  longint unsigned record_issued;
  longint unsigned write_error_last;
  int unsigned write_errors;

  // Observations
  int unsigned outstanding;
  longint unsigned cycles;
  longint unsigned blocked_read_beats;
  longint unsigned q_coefs[MaxLanes];
  longint unsigned q_cycles[MaxLanes];
  longint unsigned q_stored[MaxLanes];
  longint unsigned c_bins[MaxLanes];
  longint unsigned c_cycles[MaxLanes];
  longint unsigned d_bins[MaxLanes];
  longint unsigned d_cycles[MaxLanes];
  longint unsigned q_counted[MaxLanes];
  longint unsigned c_counted[MaxLanes];
  longint unsigned d_counted[MaxLanes];
  longint unsigned q_first[MaxLanes];
  longint unsigned q_last[MaxLanes];
  longint unsigned c_kind_bins[MaxLanes][8];
  longint unsigned c_term_bins[MaxLanes];
  longint unsigned c_packets[MaxLanes];
  // Cycles in which a lane's cap check waits for the retirement of block k - 4, and the most
  // blocks it has taken past its last retirement with a block at the head
  longint unsigned cap_waits[MaxLanes];
  int unsigned cap_ahead_most[MaxLanes];
  longint unsigned coder_held[MaxLanes];
  longint unsigned d_aborts_in_flight[MaxLanes];
  int unsigned d_abort_slots[MaxLanes];
  // Read channel and landing figures of the frames run while read_armed is set
  bit read_armed;
  longint unsigned rd_first;
  longint unsigned rd_last;
  longint unsigned rd_beats;
  longint unsigned rd_span_cycles;
  longint unsigned rd_span_beats;
  longint unsigned rd_span_slots;
  longint unsigned rd_wait_cycles;
  longint unsigned rd_wait_beats;
  longint unsigned land_empty[MaxLanes];
  longint unsigned land_empty_out[MaxLanes];
  longint unsigned land_empty_no_slot[MaxLanes];
  longint unsigned land_empty_no_burst[MaxLanes];
  bit counted_present;
  bit aborts_present;
  bit levels_present;

  // Descriptors submitted since reset, for the memory's write-region check
  logic [16*32-1:0] submitted[$];

endinterface
