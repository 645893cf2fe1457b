// AXI4 write-channel protocol checker, bound to a top of either build
module gb_axi_chk #(
    parameter int unsigned MAX_BEATS = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awlock,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 3:0] bid,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready
);
  int unsigned errors = 0;

  logic [12:0] aw_end;
  assign aw_end = {1'b0, awaddr[11:0]} + {3'b0, awlen, 2'b00} + 13'd4;

  // quiet during reset, from the second edge in reset on
  // A random start state can leave the internal reset low with no falling
  // edge, so the simulator clears the flops only at the first clock edge.
  logic in_reset_q = 1'b0;
  always @(posedge clk) in_reset_q <= !rst_n;

  a_aw_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !awvalid)
  else begin
    errors++;
    $error("axi: AWVALID during reset");
  end
  a_w_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !wvalid)
  else begin
    errors++;
    $error("axi: WVALID during reset");
  end
  a_b_reset :
  assert property (@(posedge clk) !rst_n && in_reset_q |-> !bvalid)
  else begin
    errors++;
    $error("axi: BVALID during reset");
  end

  // known controls
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, bready}))
  else begin
    errors++;
    $error("axi: unknown AWVALID, WVALID or BREADY");
  end
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown({awaddr, awlen, awsize, awburst, awid}))
  else begin
    errors++;
    $error("axi: unknown AW payload");
  end
  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wdata, wstrb, wlast}))
  else begin
    errors++;
    $error("axi: unknown W payload");
  end

  // valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}))
  else begin
    errors++;
    $error("axi: AW dropped or changed before AWREADY");
  end
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else begin
    errors++;
    $error("axi: W dropped or changed before WREADY");
  end
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else begin
    errors++;
    $error("axi: B dropped or changed before BREADY");
  end

  // burst shape
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < MAX_BEATS)
  else begin
    errors++;
    $error("axi: AWLEN %0d over %0d beats", awlen, MAX_BEATS);
  end
  a_aw_kind :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == 3'd2 && awburst == 2'b01 && awaddr[1:0] == 2'b00)
  else begin
    errors++;
    $error("axi: burst is not aligned 4-byte INCR");
  end
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_end <= 13'd4096)
  else begin
    errors++;
    $error("axi: burst at 0x%08h of %0d beats crosses 4 KB", awaddr, awlen + 1);
  end

  // beats against lengths, in order, since AXI4 writes do not interleave
  int unsigned beat;
  int unsigned aw_len_q[$];
  int unsigned w_beats_q[$];
  int unsigned aw_done;
  int unsigned w_done;
  int unsigned b_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat = 0;
      aw_len_q.delete();
      w_beats_q.delete();
      aw_done = 0;
      w_done = 0;
      b_done = 0;
    end else begin
      if (awvalid && awready) begin
        aw_len_q.push_back(awlen + 1);
        aw_done++;
      end
      if (wvalid && wready) begin
        beat++;
        a_wlast_max :
        assert (beat < MAX_BEATS || wlast)
        else begin
    errors++;
    $error("axi: no WLAST by beat %0d", MAX_BEATS);
  end
        if (wlast) begin
          w_beats_q.push_back(beat);
          w_done++;
          beat = 0;
        end
      end
      while (aw_len_q.size() != 0 && w_beats_q.size() != 0) begin
        a_wlast_len :
        assert (aw_len_q[0] == w_beats_q[0])
        else begin
    errors++;
    $error("axi: burst of %0d beats ended by WLAST after %0d", aw_len_q[0], w_beats_q[0]);
  end
        void'(aw_len_q.pop_front());
        void'(w_beats_q.pop_front());
      end
      if (bvalid && bready) begin
        b_done++;
        a_b_owed :
        assert (b_done <= aw_done && b_done <= w_done)
        else begin
    errors++;
    $error("axi: B response before its burst completed");
  end
      end
    end
  end
endmodule
