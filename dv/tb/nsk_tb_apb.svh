// =============================================================================
// nsk_tb_apb.svh : APB4 driver and reset control
// =============================================================================

class nsk_tb_apb;
  virtual nsk_tb_ctl_if bus;
  int                   wait_limit;
  longint               transfers;
  longint               errors;
  longint               sample_cycle;

  function new(virtual nsk_tb_ctl_if bus);
    this.bus   = bus;
    wait_limit = 64;
    transfers  = 0;
    errors     = 0;
  endfunction

  function void idle();
    bus.PSEL    = 1'b0;
    bus.PENABLE = 1'b0;
    bus.PWRITE  = 1'b0;
    bus.PADDR   = '0;
    bus.PWDATA  = '0;
    bus.PSTRB   = '0;
    bus.PPROT   = '0;
  endfunction

  // Inputs change at the falling edge so that the hub sees them settled at
  // the rising edge. The setup phase is the cycle after the call's first
  // falling edge. With start_now set, the caller is already at a falling edge.
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                output logic [31:0] rdata, output bit slave_error, output bit timed_out,
                input bit start_now = 0);
    int waited;
    if (!start_now) @(negedge bus.clk_core);
    bus.PSEL    = 1'b1;
    bus.PENABLE = 1'b0;
    bus.PWRITE  = write;
    bus.PADDR   = addr;
    bus.PWDATA  = wdata;
    bus.PSTRB   = write ? strobe : 4'h0;
    bus.PPROT   = 3'b000;
    @(negedge bus.clk_core);
    bus.PENABLE = 1'b1;
    waited      = 0;
    timed_out   = 0;
    forever begin
      #(1.0);
      if (bus.PREADY === 1'b1) break;
      if (++waited > wait_limit) begin
        timed_out = 1;
        break;
      end
      @(negedge bus.clk_core);
    end
    // A read returns the contents just before the edge that ends the
    // second access cycle, so the value belongs to the cycle before it
    sample_cycle = core_cycle - 1;
    rdata       = bus.PRDATA;
    slave_error = bus.PSLVERR === 1'b1;
    @(negedge bus.clk_core);
    idle();
    transfers++;
    if (slave_error || timed_out) errors++;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit ok);
    logic [31:0] unused;
    bit          slave_error;
    bit          timed_out;
    transfer(1, addr, data, 4'hF, unused, slave_error, timed_out);
    ok = !slave_error && !timed_out;
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit ok);
    bit slave_error;
    bit timed_out;
    transfer(0, addr, '0, 4'h0, data, slave_error, timed_out);
    ok = !slave_error && !timed_out && !$isunknown(data);
  endtask

  // ===========================================================================
  // Resets, driven at the falling edge of their own clock
  // ===========================================================================

  task core_reset(int cycles, bit hold_apb_idle = 1);
    @(negedge bus.clk_core);
    bus.rst_core_n = 1'b0;
    if (hold_apb_idle) idle();
    repeat (cycles) @(negedge bus.clk_core);
    bus.rst_core_n = 1'b1;
  endtask

  task helper_reset(int cycles);
    @(negedge bus.clk_helper);
    bus.rst_helper_n = 1'b0;
    repeat (cycles) @(negedge bus.clk_helper);
    bus.rst_helper_n = 1'b1;
  endtask
endclass
