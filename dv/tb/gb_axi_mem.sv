// AXI4 write-only memory with random backpressure and injected error responses
module gb_axi_mem #(
    parameter int unsigned SEED = 1,
    parameter int unsigned MAX_OUTSTANDING = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic        awlock,
    input  logic [ 3:0] awcache,
    input  logic [ 2:0] awprot,
    input  logic        awvalid,
    output logic        awready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    input  logic        wlast,
    input  logic        wvalid,
    output logic        wready,
    output logic [ 3:0] bid,
    output logic [ 1:0] bresp,
    output logic        bvalid,
    input  logic        bready
);
  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    logic [3:0]  id;
    int          beat;
    logic [1:0]  resp;
    int          delay;
  } burst_t;

  // stall chances in percent, set by the test
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_stall = 0;
  int unsigned b_delay_max = 0;

  // error injection: burst number or address window
  int          err_burst = -1;
  logic [ 1:0] err_burst_resp = 2'b10;
  logic [31:0] err_lo = 32'hFFFF_FFFF;
  logic [31:0] err_hi = 32'h0;
  logic [ 1:0] err_window_resp = 2'b11;

  logic [7:0] mem[logic [31:0]];
  burst_t aw_q[$];
  burst_t b_q[$];
  int unsigned burst_count = 0;
  int unsigned beat_count = 0;
  int unsigned errors = 0;

  // completed bursts in order, for address-sequence checks
  logic [31:0] log_addr[$];
  int          log_beats[$];
  logic [ 1:0] log_resp[$];

  int unsigned rng_state = SEED * 32'h9E37_79B9 + 1;

  function automatic int unsigned rnd();
    int unsigned x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  function automatic bit stall(int unsigned percent);
    return percent != 0 && (rnd() % 100) < percent;
  endfunction

  function automatic logic [7:0] peek(logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] peek32(logic [31:0] addr);
    return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
  endfunction

  function automatic void fill(logic [31:0] addr, int bytes, logic [7:0] value);
    for (int i = 0; i < bytes; i++) mem[addr+i] = value;
  endfunction

  function automatic void clear_log();
    log_addr.delete();
    log_beats.delete();
    log_resp.delete();
  endfunction

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      aw_q.delete();
      b_q.delete();
    end else begin
      burst_t burst;

      // address
      if (awvalid && awready) begin
        burst.addr = awaddr;
        burst.len = awlen;
        burst.id = awid;
        burst.beat = 0;
        burst.resp = 2'b00;
        burst.delay = (b_delay_max != 0) ? int'(rnd() % (b_delay_max + 1)) : 0;
        if (awsize != 3'd2 || awburst != 2'b01) begin
          errors++;
          $error("axi mem: AWSIZE %0d AWBURST %0d, expected 4-byte INCR", awsize, awburst);
        end
        aw_q.push_back(burst);
      end

      // data
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          errors++;
          $error("axi mem: W beat without an address");
        end else begin
          logic [31:0] addr;
          addr = aw_q[0].addr + 32'(aw_q[0].beat * 4);
          for (int b = 0; b < 4; b++) if (wstrb[b]) mem[addr+b] = wdata[8*b+:8];
          beat_count++;
          if (wlast !== (aw_q[0].beat == int'(aw_q[0].len))) begin
            errors++;
            $error("axi mem: WLAST %0b on beat %0d of a %0d-beat burst at 0x%08h", wlast,
                   aw_q[0].beat + 1, aw_q[0].len + 1, aw_q[0].addr);
          end
          aw_q[0].beat++;
          if (wlast || aw_q[0].beat > int'(aw_q[0].len)) begin
            burst = aw_q.pop_front();
            if (int'(burst_count) == err_burst) burst.resp = err_burst_resp;
            else if (burst.addr >= err_lo && burst.addr <= err_hi) burst.resp = err_window_resp;
            burst_count++;
            log_addr.push_back(burst.addr);
            log_beats.push_back(burst.beat);
            log_resp.push_back(burst.resp);
            b_q.push_back(burst);
          end
        end
      end

      // response, the next one may follow the handshake at once
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        void'(b_q.pop_front());
      end
      if (!bvalid || bready) begin
        if (b_q.size() != 0) begin
          if (b_q[0].delay > 0) b_q[0].delay--;
          else if (!stall(b_stall)) begin
            bvalid <= 1'b1;
            bid    <= b_q[0].id;
            bresp  <= b_q[0].resp;
          end
        end
      end

      awready <= (aw_q.size() + b_q.size() < MAX_OUTSTANDING) && !stall(aw_stall);
      wready  <= (aw_q.size() != 0) && !stall(w_stall);
    end
  end
endmodule
