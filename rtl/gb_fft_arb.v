// Job arbiter of the FFT engine. A job owns the whole FFT memory from grant to
// release, and FLL requests are served round-robin. The weak search can only
// take the memory at a bit start, so its request is granted in its own cycle or
// refused, and a refusal during an FLL job reserves the next free slot for it.
// A weak request right after the weak search's own release yields to an FLL
// request that waited through that release, which bounds every FLL wait.
module gb_fft_arb #(
    parameter NCH = 2,
    parameter WEAK_EN = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH-1:0] seq_fll_req,
    input wire weak_req,
    input wire [NCH-1:0] seq_abort,
    input wire fqa_release,
    input wire weak_release,
    input wire fft_bad,
    output reg arb_fll_grant,
    output reg [0:0] arb_grant_chan,
    output wire arb_weak_grant,
    output wire arb_busy,
    output reg [NCH-1:0] arb_abort_ack,
    output reg arb_own_fll,
    output reg arb_own_weak,
    output wire arb_job_end,
    output wire arb_bad
);

  localparam WAIT_W = 20;
  localparam HOLD_W = 23;
  localparam FLL_HOLD_MSB = 20;
  localparam CHAN_W = 1;
  localparam integer LAST_INT = NCH - 1;
  localparam [CHAN_W-1:0] LAST_CHAN = LAST_INT[CHAN_W-1:0];

  // Per-channel reads index through this function. With one channel it folds
  // to a constant zero, which keeps synthesis from reading past the one-entry
  // vectors with a one-bit index.
  function [CHAN_W-1:0] ch_entry;
    input [CHAN_W-1:0] ch;
    begin
      ch_entry = (NCH > 1) ? ch : {CHAN_W{1'b0}};
    end
  endfunction

  // requests
  wire [NCH-1:0] arb_fll_live = seq_fll_req & ~seq_abort;
  wire arb_fll_pending = |arb_fll_live;
  wire arb_free = !arb_own_fll && !arb_own_weak;
  wire arb_owner_abort = arb_own_fll && seq_abort[ch_entry(arb_grant_chan)];

  // A weak search that asked again in the cycle after each of its releases
  // would otherwise win the free engine every time and hold off the FLL
  // requests without bound.
  reg arb_weak_yield;
  wire arb_weak_live = (WEAK_EN != 0) && weak_req && !(arb_weak_yield && arb_fll_pending);

  reg arb_weak_wait;
  reg [WAIT_W-1:0] arb_wait_count;
  reg [CHAN_W-1:0] arb_next_chan;
  reg [HOLD_W-1:0] arb_hold_count;

  // An FLL job ends within about 500,000 cycles, and a weak job that an FLL
  // request waits for ends within two bits. An owner past these limits has
  // lost its client to an upset and would hold the engine for ever, so the
  // limits are checked with the legal values.
  wire arb_fll_stuck = arb_own_fll && (arb_hold_count[HOLD_W-1:FLL_HOLD_MSB] != 0);
  wire arb_weak_stuck = arb_own_weak && arb_hold_count[HOLD_W-1];

  // legal values of the ownership state
  wire arb_chan_bad = (NCH == 1) && ((arb_grant_chan != 1'b0) || (arb_next_chan != 1'b0));
  assign arb_bad = (arb_own_fll && arb_own_weak) || (arb_fll_grant && !arb_own_fll) ||
                   (arb_own_fll && arb_chan_bad) || ((WEAK_EN == 0) && arb_own_weak) ||
                   arb_fll_stuck || arb_weak_stuck;

  // A weak request in the weak job's own release cycle continues the job and
  // the release is void, because the bit it starts would otherwise be lost.
  assign arb_weak_grant = arb_weak_live && !fft_bad && (arb_free || (arb_own_weak && !arb_fll_pending));
  assign arb_busy = arb_own_fll || arb_own_weak || arb_weak_grant;
  assign arb_job_end = (arb_own_fll && (fqa_release || arb_owner_abort)) ||
                       (arb_own_weak && weak_release && !arb_weak_grant);

  wire arb_fll_go = arb_free && !arb_weak_live && !arb_weak_wait && arb_fll_pending && !fft_bad;

  // round-robin pick
  reg [CHAN_W-1:0] arb_pick;
  integer offset;
  // Only the low bits of the channel index are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  integer chan;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    arb_pick = arb_next_chan;
    for (offset = NCH - 1; offset >= 0; offset = offset - 1) begin
      chan = arb_next_chan + offset;
      if (chan >= NCH) chan = chan - NCH;
      if (arb_fll_live[ch_entry(chan[CHAN_W-1:0])]) arb_pick = chan[CHAN_W-1:0];
    end
  end

  // ownership
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_own_fll <= 1'b0;
      arb_own_weak <= 1'b0;
      arb_fll_grant <= 1'b0;
      arb_grant_chan <= 1'b0;
      arb_next_chan <= {CHAN_W{1'b0}};
    end else if (fft_bad) begin
      arb_own_fll <= 1'b0;
      arb_own_weak <= 1'b0;
      arb_fll_grant <= 1'b0;
      arb_grant_chan <= {CHAN_W{1'b0}};
      arb_next_chan <= {CHAN_W{1'b0}};
    end else begin
      arb_fll_grant <= arb_fll_go;
      if (arb_fll_go) begin
        arb_own_fll <= 1'b1;
        arb_grant_chan <= arb_pick;
        arb_next_chan <= (arb_pick == LAST_CHAN) ? {CHAN_W{1'b0}} : arb_pick + 1'b1;
      end else if (arb_own_fll && (fqa_release || arb_owner_abort)) begin
        arb_own_fll <= 1'b0;
      end
      if (arb_weak_grant) begin
        arb_own_weak <= 1'b1;
      end else if (arb_own_weak && weak_release) begin
        arb_own_weak <= 1'b0;
      end
    end
  end

  // job hold time
  wire arb_hold_run = arb_own_fll || (arb_own_weak && arb_fll_pending);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hold_count <= {HOLD_W{1'b0}};
    end else if (fft_bad || arb_fll_go || arb_weak_grant || !arb_hold_run) begin
      arb_hold_count <= {HOLD_W{1'b0}};
    end else begin
      arb_hold_count <= arb_hold_count + 1'b1;
    end
  end

  // FLL requests waiting through a weak release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_weak_yield <= 1'b0;
    end else if (fft_bad) begin
      arb_weak_yield <= 1'b0;
    end else begin
      arb_weak_yield <= arb_own_weak && weak_release && !arb_weak_grant && arb_fll_pending;
    end
  end

  // Weak search waiting after a refusal. The weak search releases in every
  // stop cycle, so the time-out only ends a mark that an upset has set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_weak_wait  <= 1'b0;
      arb_wait_count <= {WAIT_W{1'b0}};
    end else if (fft_bad) begin
      arb_weak_wait  <= 1'b0;
      arb_wait_count <= {WAIT_W{1'b0}};
    end else begin
      if (arb_weak_grant) begin
        arb_weak_wait <= 1'b0;
      end else if (arb_weak_live && arb_own_fll) begin
        arb_weak_wait <= 1'b1;
      end else if (weak_release) begin
        arb_weak_wait <= 1'b0;
      end else if (arb_weak_wait && arb_free && (&arb_wait_count)) begin
        arb_weak_wait <= 1'b0;
      end
      if (!arb_weak_wait || arb_weak_live) begin
        arb_wait_count <= {WAIT_W{1'b0}};
      end else if (arb_free) begin
        arb_wait_count <= arb_wait_count + 1'b1;
      end
    end
  end

  // abort handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_abort_ack <= {NCH{1'b0}};
    end else begin
      arb_abort_ack <= seq_abort;
    end
  end

endmodule
