// =============================================================================
// nsk_sc_reader_tests.svh : reply reader line rate, shares and protected traffic
// =============================================================================

int reader_heads = 0;

always @(posedge clk_core) begin
  if (rst_core_n && upreply.taken && upreply.frame.kind == UP_KIND_REPLY_HEAD) reader_heads++;
end

// Lowest rate credit of each domain since the last clear of the record
int credit_low[NUM_DOMAINS];

always @(posedge clk_core) begin
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (int'($signed(u_merge.rate_credit[d])) < credit_low[d]) begin
      credit_low[d] = int'($signed(u_merge.rate_credit[d]));
    end
  end
end

// Block reads kept outstanding for the domains of the mask
task automatic backlog_domains(logic [NUM_DOMAINS-1:0] active, int per_domain);
  forever begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (active[d] && domain_busy(d) < per_domain) begin
        int t;
        t = issue(d, random_port(), OP_READ_BLOCK, $urandom & ~32'd3, 16);
        if (t >= 0) expect_outcome(t);
      end
    end
    frames(1);
  end
endtask

// =============================================================================
// Line rate
// =============================================================================

task automatic line_rate(logic [NUM_DOMAINS-1:0] active, int weight_first, int weight_rest);
  int count;
  int first;
  int start;
  first = -1;
  count = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (active[d]) begin
      cfg.dom[d].weight = 4'((first < 0) ? weight_first : weight_rest);
      if (first < 0) first = d;
      count++;
    end
  end
  watchdog_limit = 200_000;
  fork
    backlog_domains(active, NUM_TAGS / count);
  join_none
  frames(300);
  start = reader_heads;
  frames(2000);
  $display("line: %0d domains, weights %0d and %0d, %0d reply heads in 2000 frames (line rate 1000)",
           count, weight_first, weight_rest, reader_heads - start);
  if (reader_heads - start < 999) begin
    fail($sformatf("%0d reply heads in 2000 frames, want at least 999", reader_heads - start));
  end
  disable fork;
  drain(4000, "line rate drain");
endtask

// =============================================================================
// Protected traffic against a flood
// =============================================================================

// Reads of one to four words at random frames, with a chance per frame in
// parts per million for each domain, and a flood of block reads by domain 0
task automatic protected_load(int frames_total, bit flood, int ppm[NUM_DOMAINS]);
  lat_hist.delete();
  lat_domain.delete();
  adm_hist.delete();
  fork
    if (flood) backlog_flood();
  join_none
  for (int n = 0; n < frames_total; n++) begin
    for (int d = 1; d < NUM_DOMAINS; d++) begin
      if (ppm[d] != 0 && chance_ppm(ppm[d])) begin
        int t;
        int words;
        words = 1 + $urandom % 4;
        t = issue(d, 4 + $urandom % (NUM_PORTS - 4), (words == 1) ? OP_READ : OP_READ_BLOCK,
                  $urandom & ~32'd3, words);
        if (t >= 0) expect_outcome(t);
      end
    end
    frames(1);
  end
  disable fork;
  drain(3000, "protected drain");
endtask

task automatic backlog_flood();
  forever begin
    if (domain_busy(0) < 8) begin
      int t;
      t = issue(0, $urandom % 4, OP_READ_BLOCK, $urandom & ~32'd3, 16);
      if (t >= 0) expect_outcome(t);
    end
    frames(1);
  end
endtask

function automatic longint unsigned p99_except_flooder();
  longint unsigned v[$];
  foreach (lat_hist[i]) begin
    if (lat_domain[i] != 0) v.push_back(lat_hist[i]);
  end
  v.sort();
  if (v.size() == 0) return 0;
  return v[(v.size()*99)/100];
endfunction

// Half of the share of every protected domain, its share taken with every
// domain that carries traffic holding replies, at 2.5 words per read
task automatic protected_flood(string name, int flood_weight, int protected_weight,
                               int protected_count, int idle_weight);
  int              ppm           [NUM_DOMAINS];
  int              traffic_weight;
  int              frames_total;
  int              samples;
  longint unsigned base_p99;
  longint unsigned flood_p99;
  if (!$value$plusargs("frames=%d", frames_total)) frames_total = 40000;
  cfg.dom[0].weight = 4'(flood_weight);
  traffic_weight = flood_weight;
  for (int d = 1; d < NUM_DOMAINS; d++) begin
    cfg.dom[d].weight = 4'((d <= protected_count) ? protected_weight : idle_weight);
    if (d <= protected_count) traffic_weight += protected_weight;
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    ppm[d] = (d >= 1 && d <= protected_count) ?
        int'(1.0e6 * 0.5 * 0.5 * real'(protected_weight) / real'(traffic_weight) / 2.5) : 0;
  end
  watchdog_limit = 8 * frames_total + 400_000;
  protected_load(frames_total, 1'b0, ppm);
  base_p99 = p99_except_flooder();
  for (int d = 0; d < NUM_DOMAINS; d++) credit_low[d] = 1 << 20;
  protected_load(frames_total, 1'b1, ppm);
  flood_p99 = p99_except_flooder();
  for (int d = 1; d <= protected_count; d++) begin
    $display("%s: domain %0d lowest rate credit %0d", name, d, credit_low[d]);
  end
  samples = 0;
  foreach (lat_domain[i]) samples += (lat_domain[i] != 0);
  $display("%s: weights %0d flooder, %0d x %0d protected, idle %0d, %0d ppm per frame", name,
           flood_weight, protected_count, protected_weight, idle_weight, ppm[1]);
  $display("%s: p99 %0d frames alone, %0d with the flood, rise %0d, %0d reads", name, base_p99,
           flood_p99, longint'(flood_p99) - longint'(base_p99), samples);
  if (flood_p99 > base_p99 + 8) fail("flooding domain adds more than 8 frames at p99");
endtask

task automatic test_rate_heavy();
  protected_flood("rate_heavy", 15, 1, NUM_DOMAINS - 1, 1);
endtask

task automatic test_rate_light();
  protected_flood("rate_light", 1, 15, NUM_DOMAINS - 1, 15);
endtask

task automatic test_rate_idle();
  protected_flood("rate_idle", 15, 1, 1, 15);
endtask

// =============================================================================
// Flood above the share
// =============================================================================

// The light domains ask for more than their share, so only the shares are
// checked and the rise is printed
task automatic test_flood_over_share();
  int              start        [NUM_DOMAINS];
  int              sum;
  int              total_weight;
  real             share;
  real             want;
  longint unsigned base_p99;
  longint unsigned flood_p99;
  cfg.dom[0].weight = 4'd15;
  for (int d = 1; d < NUM_DOMAINS; d++) cfg.dom[d].weight = 4'd1;
  total_weight = 15 + NUM_DOMAINS - 1;
  watchdog_limit = 400_000;
  light_load(6000, 1'b0);
  base_p99 = p99(1);
  fork
    begin
      frames(1000);
      for (int d = 0; d < NUM_DOMAINS; d++) start[d] = dom_replies[d];
      frames(4000);
      sum = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) sum += dom_replies[d] - start[d];
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        share = real'(dom_replies[d] - start[d]) / real'(sum);
        want  = real'(cfg.dom[d].weight) / real'(total_weight);
        $display("flood_weighted: domain %0d weight %0d replies %0d share %.4f want %.4f", d,
                 cfg.dom[d].weight, dom_replies[d] - start[d], share, want);
        if (share < want * 0.97 || share > want * 1.03) begin
          fail($sformatf("domain %0d share %.4f outside 3%% of %.4f", d, share, want));
        end
      end
      if (sum < 4000 / 2 * 9 / 10) fail($sformatf("only %0d replies in 4000 frames", sum));
    end
    light_load(6000, 1'b1);
  join
  flood_p99 = p99(1);
  $display("flood_weighted: p99 %0d frames alone, %0d with the flood, rise %0d (no limit)",
           base_p99, flood_p99, longint'(flood_p99) - longint'(base_p99));
endtask

task automatic run_reader_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "line_one":    line_rate(NUM_DOMAINS'(1), 1, 1);
    "line_two":    line_rate(NUM_DOMAINS'(3), 1, 1);
    "line_uneven": line_rate(NUM_DOMAINS'(3), 15, 1);
    "line_all":    line_rate('1, 1, 1);
    "rate_heavy":  test_rate_heavy();
    "rate_light":  test_rate_light();
    "rate_idle":   test_rate_idle();
    default:       known = 1'b0;
  endcase
endtask
