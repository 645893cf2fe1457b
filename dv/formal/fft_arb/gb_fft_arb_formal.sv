// Ownership, DR-1 and grant bounds of the FFT job arbiter at its ports
module gb_fft_arb_formal #(
    parameter NCH = 2,
    parameter JOB_MAX = 6,
    parameter BIT_MIN = 4,
  parameter BIT_MAX = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [NCH-1:0] seq_fll_req,
    input logic weak_req,
    input logic [NCH-1:0] seq_abort,
    input logic fqa_release,
    input logic weak_release,
    input logic fft_bad
);

  logic arb_fll_grant;
  logic [0:0] arb_grant_chan;
  logic arb_weak_grant;
  logic arb_busy;
  logic [NCH-1:0] arb_abort_ack;
  logic arb_own_fll;
  logic arb_own_weak;
  logic arb_job_end;
  logic arb_bad;

  gb_fft_arb #(
      .NCH(NCH),
      .WEAK_EN(1)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fll_req(seq_fll_req),
      .weak_req(weak_req),
      .seq_abort(seq_abort),
      .fqa_release(fqa_release),
      .weak_release(weak_release),
      .fft_bad(fft_bad),
      .arb_fll_grant(arb_fll_grant),
      .arb_grant_chan(arb_grant_chan),
      .arb_weak_grant(arb_weak_grant),
      .arb_busy(arb_busy),
      .arb_abort_ack(arb_abort_ack),
      .arb_own_fll(arb_own_fll),
      .arb_own_weak(arb_own_weak),
      .arb_job_end(arb_job_end),
      .arb_bad(arb_bad)
  );

  // environment state
  logic started = 1'b0;
  logic [NCH-1:0] req_q;
  logic [NCH-1:0] abort_q;
  logic fll_grant_q;
  logic weak_grant_q;
  logic own_weak_q;
  logic own_fll_q;
  logic weak_release_q;
  logic [7:0] job_age;
  logic [7:0] weak_gap;
  logic weak_refused;
  logic [7:0] fll_wait[NCH];
  logic yield_q;
  logic yield_qq;

  always @(posedge clk) begin
    started <= 1'b1;
    req_q <= seq_fll_req;
    abort_q <= seq_abort;
    fll_grant_q <= arb_fll_grant;
    weak_grant_q <= arb_weak_grant;
    own_weak_q <= arb_own_weak;
    own_fll_q <= arb_own_fll;
    weak_release_q <= weak_release;
    yield_q <= rst_n && !fft_bad && arb_own_weak && weak_release && !arb_weak_grant &&
               |(seq_fll_req & ~seq_abort);
    yield_qq <= rst_n && !fft_bad && yield_q && |(seq_fll_req & ~seq_abort);
  end

  // job length and weak request spacing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_age <= 8'd0;
      weak_gap <= 8'd255;
      weak_refused <= 1'b0;
    end else begin
      job_age <= (arb_own_fll || arb_own_weak) && !arb_fll_grant && !arb_weak_grant ? job_age + 8'd1 : 8'd0;
      weak_gap <= weak_req ? 8'd0 : (weak_gap == 8'd255 ? weak_gap : weak_gap + 8'd1);
      if (arb_weak_grant || fft_bad) weak_refused <= 1'b0;
      else if (weak_req && arb_own_fll) weak_refused <= 1'b1;
      else if (arb_fll_grant) weak_refused <= 1'b0;
    end
  end

  genvar chan;
  generate
    for (chan = 0; chan < NCH; chan = chan + 1) begin : g_chan
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fll_wait[chan] <= 8'd0;
        else if (!seq_fll_req[chan] || seq_abort[chan] ||
                 (arb_fll_grant && arb_grant_chan == chan)) fll_wait[chan] <= 8'd0;
        else if (fll_wait[chan] != 8'd255) fll_wait[chan] <= fll_wait[chan] + 8'd1;
      end

      always @(*) begin
        // A request is held until its grant or an abort.
        if (started && rst_n && req_q[chan] && !seq_fll_req[chan])
          assume (abort_q[chan] || seq_abort[chan] || (fll_grant_q && arb_grant_chan == chan));
      end
    end
  endgenerate

  // Releases come only from the owner, a job ends within JOB_MAX cycles, and
  // bit starts of the weak search are at least BIT_MIN cycles apart.
  always @(*) begin
    if (!started) assume (!rst_n);
    if (fqa_release) assume (arb_own_fll);
    if (weak_release) assume (arb_own_weak);
    if (job_age >= JOB_MAX && arb_own_fll) assume (fqa_release || arb_owner_abort());
    if (job_age >= JOB_MAX && arb_own_weak) assume (weak_release);
    if (weak_req) assume (weak_gap >= BIT_MIN - 1);
    // A refused weak search asks again at its next bit start, so the
    // arbiter's 2^20-cycle time-out is outside this proof.
    if (weak_refused && weak_gap >= BIT_MAX) assume (weak_req);
`ifdef GRANT_BOUND
    assume (!fft_bad);
`endif
  end

  function automatic logic arb_owner_abort();
    return seq_abort[arb_grant_chan];
  endfunction

  // one owner of the engine and its banks
  always @(*) begin
    if (rst_n) begin
      assert (!(arb_own_fll && arb_own_weak));
      assert (!(arb_fll_grant && arb_weak_grant));
      assert (!arb_fll_grant || arb_own_fll);
      assert (!arb_weak_grant || !arb_own_fll);
      assert (!arb_bad);
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && $past(rst_n)) begin
      // a grant goes to a live request on a free engine
      assert (!arb_fll_grant || (!own_weak_q && !weak_grant_q && !own_fll_q));
      assert (!arb_fll_grant || (req_q[arb_grant_chan] && !abort_q[arb_grant_chan]));
      // an FLL request live through a weak release is granted two cycles after it
      assert (!yield_qq || arb_fll_grant || fft_bad || $past(fft_bad));
      // DR-1: a weak job keeps the memory until its own release
      assert (!own_weak_q || arb_own_weak || $past(weak_release) || $past(fft_bad));
    end
  end

  // DR-1: after a refusal during an FLL job, no FLL job starts before the
  // weak search's next bit is granted
  always @(*) begin
    if (rst_n && weak_refused) assert (!arb_fll_grant);
    if (rst_n && !fft_bad && weak_req && weak_refused && !arb_own_fll) assert (arb_weak_grant);
  end

`ifdef COVER
  always @(*) begin
    if (rst_n) begin
      cover (arb_fll_grant && arb_grant_chan == 1'b1);
      cover (arb_weak_grant && weak_refused);
      cover (arb_fll_grant && fll_wait[0] > 8'd10);
      cover (weak_req && weak_release_q && own_weak_q && !arb_weak_grant && !arb_own_fll);
    end
  end
`endif

`ifdef GRANT_BOUND
  // grant bounds
  localparam FLL_BOUND = 57;
  generate
    for (chan = 0; chan < NCH; chan = chan + 1) begin : g_bound
      always @(*) begin
        if (rst_n) assert (fll_wait[chan] <= FLL_BOUND);
      end
    end
  endgenerate
`endif

endmodule
