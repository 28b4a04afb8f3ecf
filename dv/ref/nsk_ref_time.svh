// =============================================================================
// nsk_ref_time.svh : reconstructed time against master time
// =============================================================================

// Each endpoint must see master time plus its own constant. A sample gives
// the instant a frame marker arrived and the frame count the endpoint holds
// for it, so arrival - count x 25 ns is that constant.
class nsk_ref_time;

  string         name;
  int            num_ports;
  int            errors;
  int            print_limit;
  real           tolerance_ps;
  bit            has_offset[];
  real           first_offset[];
  real           offset_sum[];
  int            samples[];
  nsk_ref_figure deviation;

  function new(int ports, real tolerance, string label = "time");
    name              = label;
    num_ports         = ports;
    tolerance_ps      = tolerance;
    errors            = 0;
    print_limit       = 20;
    has_offset        = new[num_ports];
    first_offset      = new[num_ports];
    offset_sum        = new[num_ports];
    samples           = new[num_ports];
    deviation         = new("time_offset_deviation", "ps");
    clear();
  endfunction

  // Start over, for example after a calibration changed the constants
  function void clear();
    for (int p = 0; p < num_ports; p++) begin
      has_offset[p] = 1'b0;
      offset_sum[p] = 0.0;
      samples[p]    = 0;
    end
  endfunction

  // Start one port over, after its equalization changed
  function void restart(int port);
    has_offset[port] = 1'b0;
    offset_sum[port] = 0.0;
    samples[port]    = 0;
  endfunction

  function void sample(int port, real arrival_ps, longint count);
    real offset;
    real delta;
    offset = arrival_ps - real'(count) * FRAME_PS;
    if (!has_offset[port]) begin
      has_offset[port]   = 1'b1;
      first_offset[port] = offset;
    end
    delta = offset - first_offset[port];
    if (delta < 0) delta = -delta;
    deviation.add(delta);
    if (delta > tolerance_ps) begin
      errors++;
      if (errors <= print_limit) begin
        $display("ERROR %s: port %0d frame %0d arrives %0.1f ps off its constant",
                 name, port, count, offset - first_offset[port]);
      end
    end
    offset_sum[port] += offset;
    samples[port]++;
  endfunction

  // Mean offset of a port
  function real offset(int port);
    if (samples[port] == 0) return 0.0;
    return offset_sum[port] / samples[port];
  endfunction

  // Spread of the mean offsets over the ports that have samples
  function real spread(output int low_port, output int high_port);
    real low;
    real high;
    bit  first;
    first     = 1'b1;
    low       = 0.0;
    high      = 0.0;
    low_port  = -1;
    high_port = -1;
    for (int p = 0; p < num_ports; p++) begin
      if (samples[p] == 0) continue;
      if (first || offset(p) < low) begin
        low      = offset(p);
        low_port = p;
      end
      if (first || offset(p) > high) begin
        high      = offset(p);
        high_port = p;
      end
      first = 1'b0;
    end
    return high - low;
  endfunction

endclass
