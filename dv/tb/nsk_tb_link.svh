// =============================================================================
// nsk_tb_link.svh : fiber, SerDes state and frame monitor
// =============================================================================

// =============================================================================
// Fiber, one direction
// =============================================================================

// A word on the fiber, with the arrival time of the leading edge of bit 39
typedef struct {
  logic [39:0] data;
  realtime     t_start;
} tb_word_t;

class nsk_tb_fiber;
  string               name;
  real                 meters;
  realtime             skew;
  realtime             delay;
  real                 ber;
  int                  flips_pending;
  bit                  recording;
  logic [39:0]         sent_clean[$];
  logic [39:0]         sent_data[$];
  longint              words;
  longint              flips;
  mailbox #(tb_word_t) words_in_flight;

  function new(string name);
    this.name       = name;
    words_in_flight = new();
    ber             = 0.0;
    flips_pending   = 0;
    recording       = 0;
    words           = 0;
    flips           = 0;
    set_length(1.0, 0.0);
  endfunction

  function void set_length(real length_m, realtime skew_ps);
    meters = length_m;
    skew   = skew_ps;
    delay  = length_m * PS_PER_METER + skew_ps;
  endfunction

  // Errors land on the next words sent, one flipped bit per word
  function void inject(int count);
    flips_pending += count;
  endfunction

  function void send(logic [39:0] data, realtime t_launch);
    tb_word_t    word;
    bit          flip;
    logic [39:0] clean;
    clean = data;
    flip  = 0;
    if (flips_pending > 0) begin
      flips_pending--;
      flip = 1;
    end else if (ber > 0.0) begin
      flip = real'($urandom) < ber * 40.0 * 4294967296.0;
    end
    if (flip) begin
      data[$urandom_range(39, 0)] ^= 1'b1;
      flips++;
    end
    if (recording) begin
      sent_clean.push_back(clean);
      sent_data.push_back(data);
    end
    word.data    = data;
    word.t_start = t_launch + delay;
    void'(words_in_flight.try_put(word));
    words++;
  endfunction
endclass

// =============================================================================
// Far-end clock and data recovery
// =============================================================================

// CDR of a far end that receives the hub's transmit words (endpoint or
// parent). It follows a phase step of the incoming stream below half a unit
// interval at once. On a step of half a unit interval or more it locks to the
// nearest bit, so its word boundary moves by the rounded step in bits, the
// header leaves its fixed position and the far end loses lock. The far end
// then hunts with bitslips until the boundary is back.
class nsk_tb_cdr;
  string       name;
  bit          slip_on;
  realtime     slip_limit;
  int          offset;
  bit          started;
  realtime     expected;
  realtime     last_edge;
  logic [39:0] prev_data;
  realtime     last_step;
  realtime     largest_step;
  longint      steps_followed;
  longint      slips;
  longint      slipped_bits;
  longint      hunt_slips;
  longint      words_dropped;
  realtime     slip_times[$];

  // Steps below this size are jitter, not counted as followed steps
  localparam realtime STEP_FLOOR = 10.0;

  function new(string name);
    this.name    = name;
    if (!$value$plusargs("cdr_slip=%d", slip_on)) slip_on = 0;
    slip_limit   = T_UI / 2.0;
    offset       = 0;
    started      = 0;
    expected     = 0.0;
    last_edge    = 0.0;
    prev_data    = '0;
    last_step    = 0.0;
    largest_step = 0.0;
    steps_followed = 0;
    slips        = 0;
    slipped_bits = 0;
    hunt_slips   = 0;
    words_dropped = 0;
  endfunction

  // Counters from here on, for a test that checks one step
  function void clear_counts();
    largest_step   = 0.0;
    steps_followed = 0;
    slips          = 0;
    slipped_bits   = 0;
    hunt_slips     = 0;
    words_dropped  = 0;
    slip_times.delete();
  endfunction

  // Word recovered at the arrival of one fiber word and its word-clock edge.
  // With slips on, returns 0 when the word would overlap the one recovered
  // last, which a boundary moved later by a slip drops.
  function bit take(tb_word_t word, output logic [39:0] data, output realtime edge_time);
    realtime step;
    realtime size;
    int      bits;
    logic [79:0] pair;
    step = started ? word.t_start - expected : 0.0;
    size = step < 0.0 ? -step : step;
    expected = word.t_start + T_CORE;
    started  = 1;
    last_step = step;
    if (size > largest_step) largest_step = size;

    // Step of the incoming stream. A step of whole words moves no boundary.
    bits = int'($floor(size / T_UI + 0.5));
    if (slip_on && size >= slip_limit && bits % 40 != 0) begin
      offset = step > 0.0 ? (offset - bits % 40 + 40) % 40 : (offset + bits) % 40;
      slips++;
      slipped_bits += bits;
      slip_times.push_back($realtime);
    end else if (size >= STEP_FLOOR && size < slip_limit) begin
      steps_followed++;
    end

    // Offset 0 is the header position, where the word is the fiber word
    if (offset == 0) begin
      data = word.data;
      edge_time = word.t_start + 40.0 * T_UI + D_DES;
    end else begin
      pair = {prev_data, word.data};
      data = pair[79-offset-:40];
      edge_time = word.t_start + real'(offset) * T_UI + D_DES;
    end
    prev_data = word.data;
    if (slip_on && last_edge > 0.0 && edge_time < last_edge + T_CORE / 2.0) begin
      words_dropped++;
      return 0;
    end
    last_edge = edge_time;
    return 1;
  endfunction

  // One bit later, as a bitslip of the far end's word aligner
  function void bitslip();
    offset = (offset + 1) % 40;
    hunt_slips++;
  endfunction

  function bit off_boundary();
    return offset != 0;
  endfunction
endclass

// =============================================================================
// Transmit interpolators of the hub
// =============================================================================

// Code changes seen at a transmit lane's serializer, and a test-only forced
// code that replaces the lane's tx_fine at the serializer. With carry_model
// set (+cdr_slip=1 or by a test) the serializer also follows the carries of
// the interface specification: a word launched less than half a word after
// the one before cuts it and takes its place, and a word index skipped
// leaves the word before repeated in the gap.
typedef struct {
  longint cycle;
  int     from_code;
  int     to_code;
} tb_fine_change_t;

class nsk_tb_interpolator;
  static bit              carry_model = 0;
  static int              forced[int];
  static tb_fine_change_t changes[int][$];
  static int              largest_change[int];

  static function void force_code(int lane, int code);
    forced[lane] = code;
  endfunction

  static function void release_code(int lane);
    if (forced.exists(lane)) forced.delete(lane);
  endfunction

  static function int code_at_serializer(int lane, int pin_code);
    return forced.exists(lane) ? forced[lane] : pin_code;
  endfunction

  // The change with the wrap counts as the short way round
  static function void note_change(int lane, longint cycle, int from_code, int to_code);
    int size;
    size = to_code - from_code;
    if (size < 0) size = -size;
    if (size > 128) size = 256 - size;
    changes[lane].push_back('{cycle, from_code, to_code});
    if (!largest_change.exists(lane) || size > largest_change[lane]) largest_change[lane] = size;
    if (changes[lane].size() > 4096) void'(changes[lane].pop_front());
  endfunction

  static function void clear(int lane);
    changes[lane].delete();
    largest_change[lane] = 0;
  endfunction
endclass

// =============================================================================
// Board PLL of a child hub
// =============================================================================

// With +board_pll=1 the hub's clk_core follows the upstream recovered clock
// through a first-order PLL (nsk_tb_clocks). The reference is the phase that
// recovered clock has once aligned: the parent's launch phase plus the
// upstream fiber, so the bitslips of a relock do not pull it.
class nsk_tb_board_pll;
  static bit      enabled       = 0;
  static bit      running       = 0;
  static real     bandwidth_hz  = 100.0e3;
  static realtime parent_launch = 0.0;
  static realtime core_offset   = 0.0;
  static realtime reference_phase = 0.0;
endclass

// =============================================================================
// Receive SerDes state, driven by nsk_tb_serdes_rx
// =============================================================================

class nsk_tb_serdes;
  int      lane;
  bit      lock_request;
  bit      locked;
  int      lock_delay_min;
  int      lock_delay_max;
  realtime jitter;
  int      offset;
  longint  slips;
  longint  slips_since_lock;
  int      relocks;
  realtime last_slip_time;
  realtime lock_time;
  realtime last_edge;

  function new(int lane);
    this.lane      = lane;
    lock_request   = 1;
    locked         = 0;
    lock_delay_min = 4;
    lock_delay_max = 40;
    jitter         = 0.0;
    offset         = 0;
    slips          = 0;
    relocks        = 0;
    last_slip_time = 0.0;
    lock_time      = 0.0;
  endfunction

  function void drop_lock();
    lock_request = 0;
  endfunction

  function void restore_lock();
    lock_request = 1;
  endfunction
endclass

// =============================================================================
// Frame monitor at the SerDes pins
// =============================================================================

virtual class nsk_tb_listener;
  // Frame taken by a lane's input register, word 0 at rx_clk edge r
  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
  endfunction

  // Frame presented by a transmit lane, word 0 at core edge index cycle
  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
  endfunction

  // Downstream-format frame that a lane in UP passed to the hub's core, in
  // the cycle of its frame end
  virtual function void core_frame(int lane, int kind, logic [34:0] payload, int credit, longint cycle);
  endfunction
endclass

class nsk_tb_monitor;
  nsk_tb_listener listeners[$];
  logic [39:0]    rx_prev[];
  realtime        rx_prev_r[];
  bit             rx_word1[];
  logic [39:0]    tx_prev[];
  longint         tx_prev_cycle[];
  bit             tx_word1[];
  bit             zero_check;
  longint         nonzero_words;

  // Set by the harness when it reports the frames the hub's core takes
  bit             core_view;

  function new(int lanes);
    rx_prev       = new[lanes];
    rx_prev_r     = new[lanes];
    rx_word1      = new[lanes];
    tx_prev       = new[lanes];
    tx_prev_cycle = new[lanes];
    tx_word1      = new[lanes];
  endfunction

  function void add(nsk_tb_listener listener);
    listeners.push_back(listener);
  endfunction

  function void remove(nsk_tb_listener listener);
    foreach (listeners[index]) begin
      if (listeners[index] == listener) begin
        listeners.delete(index);
        return;
      end
    end
  endfunction

  // The word after a found frame is never taken as a header, to avoid false
  // frames made of word 1 and the next word 0.
  function void rx_word(int lane, logic [39:0] word, realtime r);
    logic [79:0] frame;
    frame = {rx_prev[lane], word};
    if (!rx_word1[lane] && frame_ok(frame)) begin
      foreach (listeners[index]) listeners[index].rx_frame(lane, frame, rx_prev_r[lane]);
      rx_word1[lane] = 1;
    end else begin
      rx_word1[lane] = 0;
    end
    rx_prev[lane]   = word;
    rx_prev_r[lane] = r;
  endfunction

  function void core_frame(int lane, int kind, logic [34:0] payload, int credit, longint cycle);
    foreach (listeners[index]) listeners[index].core_frame(lane, kind, payload, credit, cycle);
  endfunction

  function void tx_word(int lane, logic [39:0] word, longint cycle);
    logic [79:0] frame;
    if (zero_check && word !== 40'h0) nonzero_words++;
    frame = {tx_prev[lane], word};
    if (!tx_word1[lane] && frame_ok(frame)) begin
      foreach (listeners[index]) listeners[index].tx_frame(lane, frame, tx_prev_cycle[lane]);
      tx_word1[lane] = 1;
    end else begin
      tx_word1[lane] = 0;
    end
    tx_prev[lane]       = word;
    tx_prev_cycle[lane] = cycle;
  endfunction
endclass
