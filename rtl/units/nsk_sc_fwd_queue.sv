// =============================================================================
// nsk_sc_fwd_queue.sv : domain queues of request pool indices
// =============================================================================

module nsk_sc_fwd_queue
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int IDX_W       = 4,
    parameter int COUNT_W     = 5,
    parameter int DOM_W       = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1
) (
    input  logic                   clk_core,
    input  logic                   rst_core_n,
    input  logic                   push,
    input  logic [      DOM_W-1:0] push_dom,
    input  logic [      IDX_W-1:0] push_idx,
    input  logic                   pop,
    input  logic [      DOM_W-1:0] pop_dom,
    output logic [      IDX_W-1:0] head        [NUM_DOMAINS],
    output logic [    COUNT_W-1:0] count       [NUM_DOMAINS],
    output logic [NUM_DOMAINS-1:0] head_present,
    output logic [NUM_DOMAINS-1:0] head_change,
    output logic [NUM_DOMAINS-1:0] fifo_start
);

  localparam int POOL = REQ_POOL;

  // Each domain queue is a list linked through the pool entries. An entry
  // waits in at most one queue, so one link per entry is enough for every
  // domain.
  logic [IDX_W-1:0] ent_next [       POOL];
  logic [IDX_W-1:0] tail     [NUM_DOMAINS];
  logic [IDX_W-1:0] pop_next;

  assign pop_next = ent_next[head[pop_dom]];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fifo
    logic dom_push;
    logic dom_pop;

    assign dom_push = push && 32'(push_dom) == d;
    assign dom_pop = pop && 32'(pop_dom) == d;

    assign head_present[d] = count[d] != '0;
    assign fifo_start[d] = dom_push && count[d] == '0;
    assign head_change[d] = dom_pop || fifo_start[d];

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        head[d]  <= '0;
        tail[d]  <= '0;
        count[d] <= '0;
      end else begin
        if (dom_push) begin
          tail[d] <= push_idx;
        end

        // A push into an empty queue, or one emptied by this pop, is the head
        if (dom_push && (count[d] == '0 || (dom_pop && count[d] == COUNT_W'(1)))) begin
          head[d] <= push_idx;
        end else if (dom_pop) begin
          head[d] <= pop_next;
        end

        count[d] <= count[d] + COUNT_W'(dom_push) - COUNT_W'(dom_pop);
      end
    end
  end

  // Links need no reset, a link is read only after it is written
  always_ff @(posedge clk_core) begin
    if (push && count[push_dom] != '0) begin
      ent_next[tail[push_dom]] <= push_idx;
    end
  end

endmodule
