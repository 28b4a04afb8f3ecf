// =============================================================================
// nsk_tb_serdes_rx.sv : clock-slip deserializer model of one lane
// =============================================================================

// verilator coverage_off

module nsk_tb_serdes_rx (
  input  int          lane,
  output logic        rx_clk,
  output logic        rx_lock,
  output logic [39:0] rx_word,
  input  logic        rx_bitslip
);
  timeunit 1ps;
  timeprecision 1fs;
  import nsk_tb_pkg::*;

  // Serial words received so far; stream bit g is bit 39 - g % 40 of word g / 40
  tb_word_t stream[$];
  longint   stream_base;
  longint   bit_index;
  int       lock_countdown;
  bit       trace;


  task automatic fetch(longint word_index);
    tb_word_t word;
    while (stream_base + stream.size() <= word_index) begin
      rx_fiber[lane].words_in_flight.get(word);
      stream.push_back(word);
    end
    while (stream.size() > 4 && stream_base + 2 < word_index) begin
      void'(stream.pop_front());
      stream_base++;
    end
  endtask

  function automatic logic [39:0] word_at(longint first_bit);
    logic [79:0] pair;
    int          shift;
    shift = int'(first_bit % 40);
    pair  = {stream[first_bit/40-stream_base].data, stream[first_bit/40-stream_base+1].data};
    return pair[79-shift-:40];
  endfunction

  // The word whose last bit is complete at a recovered-clock edge is driven
  // T_CQ after that edge, and the lane's input register takes it at the next
  // edge. That next edge is r in the capture rule.
  initial begin
    longint  last_bit;
    realtime edge_time;
    nsk_tb_serdes state;
    int      traced;
    int      cycles_since_slip;
    rx_clk  = 1'b0;
    rx_lock = 1'b0;
    rx_word = '0;
    while (!env_ready) #(1000.0);

    // Word trace of one lane for debugging (+trace_lane=<lane>)
    trace       = $value$plusargs("trace_lane=%d", traced) && traced == lane;
    state       = serdes[lane];
    stream_base = 0;
    fetch(0);
    cycles_since_slip = 8;
    bit_index      = longint'($urandom_range(39, 0));
    state.offset   = int'(bit_index % 40);
    lock_countdown = $urandom_range(state.lock_delay_max, state.lock_delay_min);
    forever begin
      last_bit = bit_index + 39;
      fetch(bit_index / 40 + 1);
      edge_time = stream[last_bit/40-stream_base].t_start + real'(last_bit % 40 + 1) * T_UI + D_DES;
      if (state.jitter > 0.0) begin
        edge_time += (real'($urandom_range(2000, 0)) / 1000.0 - 1.0) * state.jitter;
      end

      // A step back in the stream (shorter fiber or earlier sender) drops a word
      if (edge_time < $realtime + T_CORE / 4.0) begin
        bit_index += 40;
        continue;
      end

      #(edge_time - $realtime);
      rx_clk = 1'b1;
      state.last_edge = $realtime;
      if (rx_lock) monitor.rx_word(lane, rx_word, $realtime);
      #(T_CQ);
      rx_word = word_at(bit_index);
      if (trace) begin
        $display("[%0.3f us] lane %0d word %h bit %0d lock %0d slip %0d", $realtime / 1.0e6, lane,
                 rx_word, bit_index, rx_lock, rx_bitslip);
      end
      bit_index += 40;
      #(T_CORE / 2.0 - T_CQ);
      rx_clk = 1'b0;

      // Bitslip requests and lock, once per cycle at the falling edge.
      // Requests must be one-cycle pulses at least eight cycles apart.
      cycles_since_slip++;
      if (rx_lock && rx_bitslip === 1'b1) begin
        void'(check(cycles_since_slip >= 8,
                    $sformatf("lane %0d bitslip requests %0d rx_clk cycles apart", lane,
                              cycles_since_slip)));
        cycles_since_slip = 0;
        bit_index++;
        state.slips++;
        state.slips_since_lock++;
        state.last_slip_time = $realtime;
      end
      if (rx_lock && !state.lock_request) begin
        rx_lock      = 1'b0;
        state.locked = 0;
      end else if (!rx_lock && state.lock_request) begin
        if (lock_countdown == 0) begin
          lock_countdown = $urandom_range(state.lock_delay_max, state.lock_delay_min);
          bit_index += longint'($urandom_range(39, 0));
        end else if (--lock_countdown == 0) begin
          rx_lock                = 1'b1;
          state.locked           = 1;
          state.relocks++;
          state.slips_since_lock = 0;
          state.lock_time        = $realtime;
        end
      end
      state.offset = int'(bit_index % 40);
    end
  end
endmodule
// verilator coverage_on
