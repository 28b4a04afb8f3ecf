// =============================================================================
// nsk_top_eq_update.svh : scheduled equalization updates under traffic
// =============================================================================

class nsk_top_eq_update extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_update");
  endfunction

  function logic [31:0] in_force(int port);
    return {8'h00, 8'(bench.hub.eq[port].fine), 7'b0, 1'(bench.hub.eq[port].parity), 2'b0,
            6'(bench.hub.eq[port].depth)};
  endfunction

  virtual task run();
    bit          ok;
    longint      at_frame;
    logic [31:0] irq_status;
    logic [31:0] setting;
    int          quiet_domain;
    int          quiet_port;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    // Commands to every domain in every frame
    env.parent.tag_mask   = 8'hFF;
    env.parent.tag_frames = 1;

    // Increases on two ports
    at_frame = bench.hub.count + 100;
    eq_update(0, at_frame, 3, 0, 40);
    eq_update(1, at_frame + 7, 6, 0, 200);
    // The setting in force is read against the model, because the fine
    // code moves in a series of steps
    wait_frame(at_frame + 40);
    read_reg(port_addr(0, TOP_PORT_EQ), setting);
    void'(check(setting == in_force(0), $sformatf("port 0 PORT_EQ %08h, model %08h", setting, in_force(0))));

    // Decrease with commands in the drop window is cancelled
    at_frame = bench.hub.count + 100;
    eq_update(1, at_frame, 2, 0, 10);
    wait_frame(at_frame + 10);
    read_irq(irq_status);
    void'(check(irq_status[TOP_IRQ_EQ_CANCEL], "EQ_CANCEL after a decrease over commands"));
    void'(check(bench.hub.eq[1].depth == 6, "model kept depth 6 on port 1"));

    // Decrease with the port's domain quiet around the window is applied
    quiet_port   = 0;
    quiet_domain = quiet_port % env.num_domains;
    at_frame     = bench.hub.count + 120;
    eq_update(quiet_port, at_frame, 1, 0, 90);
    wait_frame(at_frame - 40);
    env.parent.tag_mask = bench.hub.domain_bits & ~8'(1 << quiet_domain);
    wait_frame(at_frame + 4);
    env.parent.tag_mask = 8'hFF;
    wait_frame(at_frame + 40);
    void'(check(bench.hub.eq[quiet_port].depth == 1, "model applied the decrease on the quiet port"));
    read_reg(port_addr(quiet_port, TOP_PORT_EQ), setting);
    void'(check(setting == in_force(quiet_port),
                $sformatf("port %0d PORT_EQ %08h after the decrease, model %08h", quiet_port, setting,
                          in_force(quiet_port))));

    env.parent.tag_frames = 0;
    finish_checks();
    void'(check(bench.hub.eq_applied == 3 && bench.hub.eq_cancelled == 1,
                $sformatf("model applied %0d and cancelled %0d updates", bench.hub.eq_applied,
                          bench.hub.eq_cancelled)));
  endtask

endclass
