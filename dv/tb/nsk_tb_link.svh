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
  longint              words;
  longint              flips;
  mailbox #(tb_word_t) words_in_flight;

  function new(string name);
    this.name       = name;
    words_in_flight = new();
    ber             = 0.0;
    flips_pending   = 0;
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
    tb_word_t word;
    bit       flip;
    flip = 0;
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
    word.data    = data;
    word.t_start = t_launch + delay;
    void'(words_in_flight.try_put(word));
    words++;
  endfunction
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
