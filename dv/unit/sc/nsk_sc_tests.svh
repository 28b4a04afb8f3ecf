// =============================================================================
// nsk_sc_tests.svh : directed and random slow-control tests
// =============================================================================

// ===========================================================================
// Traffic helpers
// ===========================================================================

function automatic int random_port();
  return $urandom % NUM_PORTS;
endfunction

task automatic random_traffic(int count, bit with_self, bit with_block);
  for (int i = 0; i < count; i++) begin
    int     kind;
    int     hop0;
    sc_op_e op;
    int     words;
    kind  = $urandom % 10;
    hop0  = (with_self && kind == 0) ? 63 : random_port();
    op    = (kind < 5) ? OP_READ : OP_WRITE;
    words = 1;
    if (with_block && kind >= 8) begin
      op    = OP_READ_BLOCK;
      words = 1 + $urandom % 16;
    end
    issue_wait($urandom % NUM_DOMAINS, hop0, op,
               (hop0 == 63) ? 32'($urandom % 12'hE00) & ~32'd3 : $urandom & ~32'd3, words);
    if ($urandom % 4 == 0) frames(1);
  end
endtask

// Mark every outstanding request as allowed to end in any hub-made status
function automatic void allow_any_final();
  for (int t = 0; t < NUM_TAGS; t++) begin
    if (ptag[t].busy) ptag[t].any_final = 1'b1;
  end
endfunction

// ===========================================================================
// Tests
// ===========================================================================

task automatic test_basic();
  take_pct    = 70;
  up_take_pct = 80;
  random_traffic(400, 1'b1, 1'b0);
  drain(4000, "basic");
endtask

task automatic test_block();
  take_pct    = 80;
  up_take_pct = 60;
  for (int i = 0; i < 120; i++) begin
    int words;
    words = 1 + $urandom % 16;
    issue_wait($urandom % NUM_DOMAINS, (i % 8 == 0) ? 63 : random_port(), OP_READ_BLOCK,
               (i % 8 == 0) ? 32'h100 : $urandom & ~32'd3, words);
  end
  // A block read to the registers that runs into an access error
  issue_wait(0, 63, OP_READ_BLOCK, 32'hEF8, 8);
  drain(8000, "block");
endtask

task automatic test_errors();
  cfg.port[1].enable = 1'b0;
  cfg.port[2].fence  = 1'b1;
  lane_up[3]         = 1'b0;
  for (int i = 0; i < 4; i++) begin
    issue_wait(i % NUM_DOMAINS, NUM_PORTS + i, OP_READ, 32'h10);
    issue_wait(i % NUM_DOMAINS, 62, OP_WRITE, 32'h10);
    issue_wait(i % NUM_DOMAINS, 1, OP_READ, 32'h20);
    issue_wait(i % NUM_DOMAINS, 2, OP_READ, 32'h30);
    issue_wait(i % NUM_DOMAINS, 3, OP_READ, 32'h40);
    issue_wait(i % NUM_DOMAINS, 63, sc_op_e'(4'd9), 32'h40);
    issue_wait(i % NUM_DOMAINS, 63, OP_READ, 32'hF04);
    issue_wait(i % NUM_DOMAINS, 0, OP_READ, 32'h50);
    issue_wait(i % NUM_DOMAINS, NUM_PORTS, OP_READ_BLOCK, 32'h60, 16);
    issue_wait(i % NUM_DOMAINS, 1, OP_READ_BLOCK, 32'h70, 9);
  end
  drain(2000, "errors");
endtask

// A reply that comes after its request timed out must not complete the next
// request on the same link tag (quota 1)
task automatic test_timeout_late();
  int t;
  int stale_before;
  cfg.port[0].quota    = 5'd1;
  cfg.glb.sc_timeout   = 20'd600;
  ep_no_flush[0]       = 1'b1;
  ep_extra_delay[0]    = 800;
  t                    = issue(1, 0, OP_READ, 32'h1234);
  ptag[t].expect_final = ST_TIMEOUT;
  ptag[t].expect_data  = 1'b0;
  drain(2000, "timeout_late first");
  ep_extra_delay[0] = 0;
  for (int i = 0; i < 6; i++) begin
    issue_wait(1, 0, OP_READ, 32'h2000 + 32'(16 * i));
    drain(2000, "timeout_late next");
  end
  frames(1000);
  if (ep_pend[0].size() != 0) fail("late request never answered by the endpoint");
  if (hub_stale == 0) fail("late reply not seen as stale");
  if (hub_timeouts != 1) fail($sformatf("%0d timeouts, want 1", hub_timeouts));
endtask

// A request dropped by the far end times out by its own age while the port
// keeps answering later requests
task automatic test_timeout_drop();
  int              t;
  longint unsigned start;
  cfg.glb.sc_timeout   = 20'd600;
  ep_drop[2]           = 1;
  t                    = issue(0, 2, OP_READ, 32'h3000);
  start                = frame_no;
  ptag[t].expect_final = ST_TIMEOUT;
  ptag[t].expect_data  = 1'b0;
  for (int i = 0; i < 40; i++) begin
    int u;
    frames(10);
    u = issue(1, 2, OP_READ, 32'h3100 + 32'(16 * i));
    if (u >= 0) ptag[u].any_final = 1'b1;
  end
  drain(2000, "timeout_drop");
  if (hub_timeouts == 0) begin
    fail("dropped request never timed out");
  end else if (first_timeout_frame - start > 64'(600 / 2 + 40)) begin
    fail($sformatf(
         "first timeout %0d frames after the request, timeout 300 frames",
         first_timeout_frame - start
         ));
  end
endtask

task automatic test_link_loss();
  ep_extra_delay[1] = 200;
  for (int i = 0; i < 6; i++) issue_wait(i % NUM_DOMAINS, 1, OP_READ, 32'h100 + 32'(4 * i));
  frames(60);
  allow_any_final();
  lane_up[1]  = 1'b0;
  lost_req[1] = 1'b1;
  frames(40);
  issue_wait(0, 1, OP_READ, 32'h200);
  drain(500, "link_loss down");
  ep_extra_delay[1] = 0;
  lane_up[1]    = 1'b1;
  relock_req[1] = 1'b1;
  frames(20);
  for (int i = 0; i < 40; i++) issue_wait(i % NUM_DOMAINS, 1, OP_READ, 32'h300 + 32'(4 * i));
  drain(3000, "link_loss after relock");
endtask

task automatic test_crc();
  dn_err_ppm         = 20_000;
  up_err_ppm         = 20_000;
  parent_err_ppm     = 0;
  cfg.glb.sc_timeout = 20'd1500;
  errors_expected    = 1'b1;
  random_traffic(800, 1'b0, 1'b1);
  drain(20000, "crc with errors");
  errors_expected = 1'b0;
  dn_err_ppm = 0;
  up_err_ppm = 0;
  frames(2000);
  random_traffic(200, 1'b1, 1'b1);
  drain(6000, "crc after errors");
endtask

task automatic test_reset();
  // Every endpoint first records reset identifier 1, the value the hub
  // uses first after its own reset
  for (int p = 0; p < NUM_PORTS; p++) relock_req[p] = 1'b1;
  frames(200);
  take_pct = 80;
  random_traffic(100, 1'b1, 1'b1);
  hub_reset();
  for (int p = 0; p < NUM_PORTS; p++) relock_req[p] = 1'b1;
  parent_credit_reset();
  frames(40);
  random_traffic(150, 1'b1, 1'b1);
  drain(8000, "reset");
endtask

// First request right after reset, taken in the first frame
task automatic test_reset_first();
  hub_reset();
  void'(issue(0, 63, OP_READ, 32'h44));
  void'(issue(1, 0, OP_READ, 32'h48));
  drain(400, "reset_first");
endtask

// Relock during a credit reset joins the reset in progress
task automatic test_relock_reset();
  int t;
  cfg.glb.sc_timeout = 20'd400;
  ep_silent[2] = 1'b1;
  t = issue(0, 2, OP_READ, 32'h10);
  expect_outcome(t);
  drain(1000, "relock_reset timeout");
  relock_req[2] = 1'b1;
  frames(3);
  relock_req[2] = 1'b1;
  ep_silent[2]  = 1'b0;
  frames(600);
  for (int i = 0; i < 60; i++) issue_wait(i % NUM_DOMAINS, 2, OP_READ, 32'h40 + 32'(4 * i));
  drain(3000, "relock_reset after");
endtask

// Relocks under reply load, with replies staged at each ack
task automatic test_relock_traffic();
  up_take_pct     = 90;
  errors_expected = 1'b1;
  for (int k = 0; k < 30; k++) begin
    int p;
    p = k % NUM_PORTS;
    random_traffic(12, 1'b0, 1'b1);
    allow_any_final();
    lane_up[p]  = 1'b0;
    lost_req[p] = 1'b1;
    frames(2);
    lane_up[p]    = 1'b1;
    relock_req[p] = 1'b1;
  end
  drain(8000, "relock_traffic");
  errors_expected = 1'b0;
  random_traffic(200, 1'b1, 1'b1);
  drain(8000, "relock_traffic after");
endtask

// Credit reset from the parent with replies buffered in the hub
task automatic test_parent_reset();
  up_take_pct = 5;
  for (int i = 0; i < 12; i++)
    issue_wait(i % NUM_DOMAINS, random_port(), OP_READ_BLOCK, 32'h800, 16);
  frames(300);
  parent_credit_reset();
  up_take_pct = 100;
  frames(400);
  if (!parent_counting) fail("no CREDIT_ACK from the hub");
  random_traffic(100, 1'b1, 1'b1);
  drain(4000, "parent_reset after");
  if (parent_stale != 0) $display("note: %0d stale replies before the ack", parent_stale);
endtask

// Weighted share with every domain backlogged by block reads
task automatic test_fairness();
  int    weight [NUM_DOMAINS];
  int    total_weight;
  int    start [NUM_DOMAINS];
  int    sum;
  real   share;
  real   want;
  total_weight = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    weight[d] = 1 + (d % 4) * 2;
    cfg.dom[d].weight    = 4'(weight[d]);
    cfg.dom[d].min_cells = 10'd20;
    total_weight += weight[d];
  end
  cfg.glb.pool_cells = 12'(REPLY_WORDS / 2 - NUM_DOMAINS - 20 * NUM_DOMAINS);
  watchdog_limit = 200_000;
  fork
    begin
      forever begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          int n = 0;
          for (int t = 0; t < NUM_TAGS; t++) n += (ptag[t].busy && ptag[t].domain == d);
          if (n < NUM_TAGS / NUM_DOMAINS) begin
            int t;
            t = issue(d, random_port(), OP_READ_BLOCK, $urandom & ~32'd3, 16);
            if (t >= 0) expect_outcome(t);
          end
        end
        frames(1);
      end
    end
  join_none
  frames(2000);
  for (int d = 0; d < NUM_DOMAINS; d++) start[d] = dom_replies[d];
  frames(20000);
  sum = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) sum += dom_replies[d] - start[d];
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    share = real'(dom_replies[d] - start[d]) / real'(sum);
    want  = real'(weight[d]) / real'(total_weight);
    $display("fairness: domain %0d weight %0d replies %0d share %.4f want %.4f", d, weight[d],
             dom_replies[d] - start[d], share, want);
    if (share < want * 0.97 || share > want * 1.03) begin
      fail($sformatf("domain %0d share %.4f outside 3%% of %.4f", d, share, want));
    end
  end
  if (sum < 20000 / 2 * 9 / 10)
    fail($sformatf("upstream carried only %0d replies in 20000 frames", sum));
  disable fork;
endtask

// A flooding domain raises another domain's 99th-percentile latency by at
// most 8 frames
function automatic longint unsigned p99(int domain_lo);
  longint unsigned v[$];
  foreach (lat_hist[i]) if (lat_domain[i] >= domain_lo) v.push_back(lat_hist[i]);
  v.sort();
  if (v.size() == 0) return 0;
  return v[(v.size()*99)/100];
endfunction

task automatic light_load(int frames_total, bit flood);
  int n;
  n = 0;
  lat_hist.delete();
  lat_domain.delete();
  fork
    begin
      forever begin
        if (flood) begin
          int busy = 0;
          for (int t = 0; t < NUM_TAGS; t++) busy += (ptag[t].busy && ptag[t].domain == 0);
          if (busy < 8) begin
            int t;
            t = issue(0, $urandom % 4, OP_READ_BLOCK, $urandom & ~32'd3, 16);
            if (t >= 0) expect_outcome(t);
          end
        end
        frames(1);
      end
    end
  join_none
  while (n < frames_total) begin
    if ($urandom % 10 == 0) begin
      int t;
      t = issue(
          1 + $urandom % (NUM_DOMAINS - 1),
          4 + $urandom % (NUM_PORTS - 4),
          OP_READ,
          $urandom & ~32'd3
      );
      if (t >= 0) expect_outcome(t);
    end
    frames(1);
    n++;
  end
  disable fork;
  drain(3000, "flood drain");
endtask

task automatic test_flood();
  longint unsigned base_p99;
  longint unsigned flood_p99;
  watchdog_limit = 400_000;
  light_load(6000, 1'b0);
  base_p99 = p99(1);
  light_load(6000, 1'b1);
  flood_p99 = p99(1);
  $display("flood: p99 latency %0d frames alone, %0d frames with a flooding domain", base_p99,
           flood_p99);
  if (flood_p99 > base_p99 + 8) fail("flooding domain adds more than 8 frames at p99");
endtask

// Bursts of 1 to window plus one lost reply heads, then bodies, from the first
// word of a block read on an idle port. A burst of a whole window leaves the
// endpoint without credit, so only the timer can end the read.
task automatic test_reply_burst();
  cfg.glb.sc_timeout = 20'd600;
  for (int body = 0; body < 2; body++) begin
    for (int k = 1; k <= REPLY_WINDOW + 1; k++) begin
      int         t;
      sc_status_e want;
      if (body != 0) ep_lose_bodies[0] = k;
      else ep_lose_heads[0] = k;
      t = issue(1, 0, OP_READ_BLOCK, 32'h400, 16);
      if (t < 0) begin
        fail("reply_burst: no free tag");
        return;
      end
      ptag[t].any_final = 1'b1;
      drain(3000, $sformatf("reply_burst %s %0d", (body != 0) ? "bodies" : "heads", k));
      want = (body == 0 && k >= REPLY_WINDOW) ? ST_TIMEOUT : ST_LINK_DOWN;
      if (final_status[t] != want) begin
        fail($sformatf("reply_burst: %0d %s lost, read ended with %s, want %s", k,
                       (body != 0) ? "bodies" : "heads", final_status[t].name(), want.name()));
      end
      ep_lose_heads[0]  = 0;
      ep_lose_bodies[0] = 0;

      // Clean traffic once the credit reset is over
      frames(800);
      for (int i = 0; i < 8; i++) begin
        issue_wait(i % NUM_DOMAINS, 0, OP_READ_BLOCK, 32'h800 + 32'(64 * i), 4);
      end
      drain(3000, "reply_burst after");
    end
  end
endtask

task automatic run_test(string name);
  case (name)
    "basic":          test_basic();
    "block":          test_block();
    "errors":         test_errors();
    "timeout_late":   test_timeout_late();
    "timeout_drop":   test_timeout_drop();
    "link_loss":      test_link_loss();
    "crc":            test_crc();
    "reset":          test_reset();
    "reset_first":    test_reset_first();
    "relock_reset":   test_relock_reset();
    "relock_traffic": test_relock_traffic();
    "parent_reset":   test_parent_reset();
    "fairness":       test_fairness();
    "flood":          test_flood();
    "reply_burst":    test_reply_burst();
    default:          fail($sformatf("unknown test %s", name));
  endcase
endtask
