// Top level, small build: carrier commits in the load cycle of a commit job and behind a running job
`timescale 1ns / 1ps
module tb_top_coh_commit_small;
  `include "gb_top_env.svh"

  // A job that starts in cycle j loads at the end of j + 53, and the engine
  // is free again in j + 54.
  localparam int JOB_CYCLES = 54;
  localparam int COMMIT_BOUND = 108;
  localparam logic [31:0] COMMIT = 32'h1 << TX_CTRL_COMMIT;
  localparam logic [31:0] SRST = 32'h1 << TX_CTRL_SRST;

  // constant words of the commits
  localparam logic [31:0] C_FIRST = 32'd1;
  localparam logic [31:0] C_SECOND = 32'd3;
  localparam logic [31:0] C_REFUSED = 32'h0BAD_0000;
  localparam logic [31:0] C_AFTER = 32'd5;
  localparam logic [31:0] C_REFRESH = 32'h0000_0101;
  localparam logic [31:0] RATIO_5_7 = (32'd7 << TX_COH_RATIO_N_LSB) | 32'd5;

  // APB transfers placed at given access cycles, counted in clock edges
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    longint access;
    logic [31:0] rdata;
    bit slverr;
  } transfer_t;

  transfer_t plan[$];

  function automatic int add(bit write, logic [11:0] addr, logic [31:0] wdata, longint access);
    transfer_t t;
    if (plan.size() > 0 && access < plan[plan.size()-1].access + 2)
      $fatal(1, "planned access %0d overlaps the one before", access);
    t.write = write;
    t.addr = addr;
    t.wdata = wdata;
    t.access = access;
    t.rdata = '0;
    t.slverr = 1'b0;
    plan.push_back(t);
    return plan.size() - 1;
  endfunction

  // Each edge drives the bus once. A transfer's setup may start at the edge
  // that ends the access before it, so two accesses can be two cycles apart.
  task automatic run_plan();
    int i = 0;
    @(posedge clk);
    if (plan.size() == 0) return;
    if (plan[0].access <= longint'(cycle)) $fatal(1, "planned access %0d already passed", plan[0].access);
    forever begin
      longint now;
      now = longint'(cycle);
      if (plan[i].access == now - 1) begin
        if (apb.pready !== 1'b1) fail($sformatf("wait state in the access to 0x%03h", plan[i].addr));
        plan[i].rdata = apb.prdata;
        plan[i].slverr = apb.pslverr === 1'b1;
        i++;
      end
      if (i == plan.size()) begin
        apb.psel <= 1'b0;
        apb.penable <= 1'b0;
        apb.pwrite <= 1'b0;
        break;
      end
      if (plan[i].access == now + 1) begin
        apb.psel <= 1'b1;
        apb.penable <= 1'b0;
        apb.pwrite <= plan[i].write;
        apb.paddr <= plan[i].addr;
        apb.pwdata <= plan[i].write ? plan[i].wdata : 32'h0;
        apb.pstrb <= plan[i].write ? 4'hF : 4'h0;
        apb.pprot <= 3'b000;
      end else if (plan[i].access == now) begin
        apb.penable <= 1'b1;
      end else begin
        apb.psel <= 1'b0;
        apb.penable <= 1'b0;
        apb.pwrite <= 1'b0;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_coh_idle(string what);
    logic [31:0] status;
    longint unsigned start = cycle;
    do apb.read(REG_TX_STATUS, status); while (status[TX_STATUS_COH_PENDING] && cycle - start < 1000);
    if (status[TX_STATUS_COH_PENDING]) fail($sformatf("%s: COH_PENDING still set 1,000 cycles on", what));
  endtask

  function automatic void expect_pending(int index, int commit, bit wanted, string what);
    if (plan[index].slverr || plan[index].rdata[TX_STATUS_COH_PENDING] !== wanted)
      fail($sformatf("%s: TX_STATUS 0x%08h with its setup cycle %0d cycles after the COMMIT, COH_PENDING %0d expected",
                     what, plan[index].rdata, plan[index].access - 1 - plan[commit].access, wanted));
  endfunction

  // TX_CARR_PHASE moved by c per cycle between two reads
  function automatic void expect_slope(int first, int second, logic [31:0] c, string what);
    longint span;
    logic [31:0] moved;
    span = plan[second].access - plan[first].access;
    moved = plan[second].rdata - plan[first].rdata;
    if (moved !== c * 32'(span))
      fail($sformatf("%s: TX_CARR_PHASE moved by 0x%08h over %0d cycles, C = 0x%08h", what, moved, span, c));
  endfunction

  // One commit with the engine free and a TX_STATUS read whose setup cycle is
  // offset cycles after the COMMIT access
  task automatic probe_pending(longint offset, output bit pending);
    int read;
    plan.delete();
    void'(add(1, REG_TX_CTRL, COMMIT, longint'(cycle) + 10));
    read = add(0, REG_TX_STATUS, 0, plan[0].access + offset + 1);
    run_plan();
    pending = plan[read].rdata[TX_STATUS_COH_PENDING];
    wait_coh_idle("pending probe");
  endtask

  // With N = 0 nothing but a commit starts a job, so every commit finds the
  // engine free and takes the same time. The last cycle in which
  // COH_PENDING still reads 1 is the load cycle.
  task automatic find_load_cycle(output longint load_offset);
    bit pending;
    bit last;
    load_offset = -1;
    last = 1'b1;
    for (longint offset = JOB_CYCLES - 4; offset <= JOB_CYCLES + 4; offset++) begin
      probe_pending(offset, pending);
      if (pending && !last) fail($sformatf("COH_PENDING set again %0d cycles after the COMMIT", offset));
      if (pending) load_offset = offset;
      last = pending;
    end
    $display("cycle %0d: with the engine free, COH_PENDING reads 1 up to %0d cycles after the COMMIT access", cycle,
             load_offset);
    if (load_offset != JOB_CYCLES)
      fail($sformatf("commit with the engine free: load cycle %0d cycles after the COMMIT access, %0d expected",
                     load_offset, JOB_CYCLES));
  endtask

  // A second COMMIT in the load cycle e of the first commit job keeps
  // COH_PENDING set, and a second commit job loads the same shadow words at
  // e + 54. Had the COMMIT come a cycle early, the flag would read 0 from
  // e + 1, and a cycle late, it would still read 1 at e + 55.
  task automatic commit_in_load_cycle(longint load_offset);
    longint load;
    int old_first;
    int old_last;
    int second;
    int kept;
    int new_first;
    int new_last;
    int refused;
    int cleared;
    int taken;
    int late_first;
    int late_last;
    logic [31:0] word;

    apb.write(REG_TX_COH_CWORD, C_SECOND);
    plan.delete();
    load = longint'(cycle) + 10 + load_offset;
    void'(add(1, REG_TX_CTRL, COMMIT, load - load_offset));
    old_first = add(0, REG_TX_CARR_PHASE, 0, load - 40);
    old_last = add(0, REG_TX_CARR_PHASE, 0, load - 10);
    second = add(1, REG_TX_CTRL, COMMIT, load);
    kept = add(0, REG_TX_STATUS, 0, load + 2);
    new_first = add(0, REG_TX_CARR_PHASE, 0, load + 4);
    new_last = add(0, REG_TX_CARR_PHASE, 0, load + 44);
    refused = add(1, REG_TX_COH_CWORD, C_REFUSED, load + JOB_CYCLES);
    cleared = add(0, REG_TX_STATUS, 0, load + JOB_CYCLES + 2);
    taken = add(1, REG_TX_COH_CWORD, C_AFTER, load + JOB_CYCLES + 4);
    late_first = add(0, REG_TX_CARR_PHASE, 0, load + 100);
    late_last = add(0, REG_TX_CARR_PHASE, 0, load + 300);
    run_plan();

    expect_pending(kept, second, 1'b1, "COMMIT in the load cycle");
    if (!plan[refused].slverr)
      fail("TX_COH_CWORD write taken in the load cycle of the second commit job, PSLVERR expected");
    expect_pending(cleared, second, 1'b0, "second commit job loaded");
    if (plan[taken].slverr) fail("TX_COH_CWORD write refused after the second commit job");

    // C_SECOND from the first load on, and the second job applied it again;
    // neither later write reached the phase
    expect_slope(old_first, old_last, C_FIRST, "before the first load");
    expect_slope(new_first, new_last, C_SECOND, "between the two loads");
    expect_slope(late_first, late_last, C_SECOND, "after the second load");
    apb.read(REG_TX_COH_CWORD, word);
    if (word !== C_AFTER)
      fail($sformatf("TX_COH_CWORD reads 0x%08h after the last write, 0x%08h expected", word, C_AFTER));
    $display("cycle %0d: COMMIT in the load cycle kept COH_PENDING, which cleared %0d cycles after that COMMIT",
             cycle, JOB_CYCLES + 1);
  endtask

  // The TX soft reset sets the refresh flag, so with N != 0 a refresh job
  // starts in the first cycle out of it, x + 1. A COMMIT d cycles after the
  // release waits for that job's load at x + 54, and its own job loads at
  // x + 108, so COH_PENDING reads 0 from x + 109 for every d from 2 to 54.
  task automatic commit_behind_refresh(int delay, logic [31:0] c_old, logic [31:0] c_new);
    longint released;
    longint clear_offset;
    int commit;
    int old_first;
    int old_last;
    int waiting;
    int refused;
    int cleared;
    int new_first;
    int new_last;
    string what;

    what = $sformatf("COMMIT %0d cycles into the refresh job", delay - 1);
    apb.write(REG_TX_COH_CWORD, c_new);
    apb.write(REG_TX_CTRL, SRST);
    repeat (10) @(posedge clk);
    plan.delete();
    released = longint'(cycle) + 10;
    void'(add(1, REG_TX_CTRL, 32'h0, released));
    commit = add(1, REG_TX_CTRL, COMMIT, released + delay);
    old_first = add(0, REG_TX_CARR_PHASE, 0, released + 58);
    old_last = add(0, REG_TX_CARR_PHASE, 0, released + 98);
    waiting = add(0, REG_TX_STATUS, 0, released + 2 * JOB_CYCLES - 4);
    refused = add(1, REG_TX_COH_CWORD, C_REFUSED, released + 2 * JOB_CYCLES);
    cleared = add(0, REG_TX_STATUS, 0, released + 2 * JOB_CYCLES + 2);
    new_first = add(0, REG_TX_CARR_PHASE, 0, released + 150);
    new_last = add(0, REG_TX_CARR_PHASE, 0, released + 300);
    run_plan();

    expect_pending(waiting, commit, 1'b1, what);
    if (!plan[refused].slverr)
      fail($sformatf("%s: TX_COH_CWORD write taken in the load cycle, PSLVERR expected", what));
    expect_pending(cleared, commit, 1'b0, what);
    expect_slope(old_first, old_last, c_old, {what, ", before the load"});
    expect_slope(new_first, new_last, c_new, {what, ", after the load"});
    clear_offset = plan[cleared].access - 1 - plan[commit].access;
    $display("cycle %0d: %s, COH_PENDING reads 0 from %0d cycles after the COMMIT access (bound %0d)", cycle, what,
             clear_offset, COMMIT_BOUND);
    if (clear_offset > COMMIT_BOUND) fail($sformatf("%s: COH_PENDING set beyond %0d cycles", what, COMMIT_BOUND));
  endtask

  initial begin
    longint load_offset;

    hard_reset();
    repeat (20) @(posedge clk);

    // N = 0: the phase steps by C alone and no job but a commit is due
    apb.write(REG_TX_COH_CTRL, 32'h0);
    apb.write(REG_TX_COH_RATIO, 32'h0);
    apb.write(REG_TX_COH_CWORD, C_FIRST);
    apb.write(REG_TX_COH_CNUM, 32'h0);
    apb.write(REG_TX_CTRL, COMMIT);
    wait_coh_idle("commit of N = 0");

    find_load_cycle(load_offset);
    commit_in_load_cycle(load_offset);

    // N = 7 with EN off and K = 0 keeps the step at C exactly, and makes
    // the refresh job due after every reset.
    apb.write(REG_TX_COH_RATIO, RATIO_5_7);
    apb.write(REG_TX_COH_CWORD, C_REFRESH);
    apb.write(REG_TX_CTRL, COMMIT);
    wait_coh_idle("commit of N = 7");
    commit_behind_refresh(2, C_REFRESH, C_REFRESH + 32'h102);
    commit_behind_refresh(27, C_REFRESH + 32'h102, C_REFRESH + 32'h204);
    commit_behind_refresh(54, C_REFRESH + 32'h204, C_REFRESH + 32'h306);
    finish_test();
  end
endmodule
