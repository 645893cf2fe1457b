// Top level, small build: power-up to AOS frames in memory at SF 12 and -18 dB chip SNR
`timescale 1ns / 1ps
`define GB_WATCHDOG 400000000
`define GB_MEM_SEED 5
module tb_top_chain_low_snr_small;
  `include "gb_top_env.svh"

  localparam int FRAME_LEN = 16;
  localparam int ST_TRACK = 5;
  localparam int FRAME_CYCLES = 102500;

  // run length, raised by the long run outside CI
  int frames_wanted = 40;
  int frames_sent = 0;
  longint unsigned track_limit = 6000000;
  longint unsigned frame_limit = 6000000;
  real chip_snr_db = -18.0;
  int seed = 31;

  longint unsigned start_cycle;
  longint unsigned track_cycle = 0;
  longint unsigned first_frame_cycle = 0;
  longint unsigned last_frame_cycle = 0;
  int good_records = 0;
  int crc_records = 0;
  int header_records = 0;

  // losses of lock in TRACK, each lasting until frame sync is locked again
  int lock_losses = 0;
  bit tracking = 1'b0;
  bit in_outage = 1'b0;
  longint unsigned outage_start;
  int outage_frames = 0;

  // A record whose frame failed its checks is delivered with the failed
  // status, and its payload cannot be matched, so only its framing is checked.
  function automatic void check_failed_record(logic [31:0] offset, logic [31:0] status);
    logic [31:0] word0 = ring_word(RING_CH0, offset);
    int len = int'(word0[15:0]);
    int count;
    if (word0 !== 32'(gbm_rec_header(len, RING_CH0, ring_seq[RING_CH0])))
      fail($sformatf("failed record %0d: header 0x%08h", ring_records[RING_CH0], word0));
    if (len != FRAME_LEN) fail($sformatf("failed record %0d: length %0d", ring_records[RING_CH0], len));
    if (status[8] !== 1'b0 || status[9] !== 1'b0)
      fail($sformatf("failed record %0d: status 0x%08h names another channel or a buffer error",
                     ring_records[RING_CH0], status));
    count = gbm_bursts(int'(ring_base[RING_CH0]), int'(ring_size[RING_CH0]),
                       int'((offset + 8) % ring_size[RING_CH0]), gbm_rec_size(len) - 8) +
        gbm_bursts(int'(ring_base[RING_CH0]), int'(ring_size[RING_CH0]), int'(offset), 8);
    for (int b = 0; b < count; b++)
      if (next_ring_burst(RING_CH0) < 0) fail($sformatf("failed record %0d: burst %0d not seen", ring_records[RING_CH0], b));
    if (!status[0]) crc_records++;
    else header_records++;
    ring_seq[RING_CH0]++;
    ring_records[RING_CH0]++;
  endfunction

  task automatic drain();
    logic [31:0] wptr;
    apb.read(ring_reg(RING_CH0, REG_RING_WPTR), wptr);
    while (ring_rptr[RING_CH0] != wptr) begin
      logic [31:0] offset = ring_rptr[RING_CH0];
      logic [31:0] status = ring_word(RING_CH0, offset + 4);
      int len = int'(ring_word(RING_CH0, offset) & 32'hFFFF);
      if (first_frame_cycle == 0) first_frame_cycle = cycle;
      if (status[0] && status[1]) begin
        check_record(RING_CH0, offset, 0);
        good_records++;
      end else begin
        check_failed_record(offset, status);
      end
      if (len < 8 || len > 1024) begin
        ring_rptr[RING_CH0] = wptr;
        break;
      end
      ring_rptr[RING_CH0] = (offset + 32'(gbm_rec_size(len))) % ring_size[RING_CH0];
    end
    apb.write(ring_reg(RING_CH0, REG_RING_RPTR), ring_rptr[RING_CH0]);
  endtask

  task automatic poll(output logic [31:0] status);
    apb.read(ch_reg(0, REG_CH_STATUS), status);
    if (status[13:0] !== last_status[0][13:0]) begin
      $display("cycle %0d: channel 0 status 0x%04h, state %0d", cycle - start_cycle, status[13:0], status[2:0]);
      last_status[0] = status;
    end
    if (int'(status[2:0]) == ST_TRACK) tracking = 1'b1;
    else if (tracking && !in_outage) begin
      lock_losses++;
      in_outage = 1'b1;
      outage_start = cycle;
    end
    if (in_outage && int'(status[2:0]) == ST_TRACK && status[CH_STATUS_FRAME_LOCK]) begin
      in_outage = 1'b0;
      outage_frames += int'((cycle - outage_start) / FRAME_CYCLES) + 2;
    end
  endtask

  initial begin
    int link;
    logic [31:0] status;
    logic [31:0] loop2;
    logic [31:0] count_frames, count_crc, count_hdr, count_slot, count_lock, count_fail, ring_drop;

    void'($value$plusargs("frames=%d", frames_wanted));
    void'($value$plusargs("sent=%d", frames_sent));
    void'($value$plusargs("track_limit=%d", track_limit));
    void'($value$plusargs("frame_limit=%d", frame_limit));
    void'($value$plusargs("snr=%f", chip_snr_db));
    void'($value$plusargs("stim_seed=%d", seed));
    // the frames sent during acquisition are lost, about one per 102,000 cycles
    if (frames_sent < frames_wanted + 80) frames_sent = frames_wanted + 80;

    link = gbm_link_new(FRAME_LEN, TEST_TFVN, TEST_SCID, 5, seed, 300);
    gbm_link_frames(link, frames_sent);
    source[0] = make_source(link, seed, chip_snr_db, -3100.0, 612.6, 12, 5);
    source_on[0] = 1'b1;

    // power-up and register set-up at the reset search settings
    hard_reset();
    start_cycle = cycle;
    ring_setup(RING_CH0, 32'h8000_0000, 32'h0000_0800, link);
    channel_config(0, 12, FRAME_LEN, 5);
    if ($value$plusargs("loop2=%h", loop2)) apb.write(ch_reg(0, REG_CH_LOOP2), loop2);
    dma_start();
    apb.write(ch_reg(0, REG_CH_CTRL), (32'h1 << CH_CTRL_ENABLE) | (32'h1 << CH_CTRL_COMMIT) |
              (32'h1 << CH_CTRL_DELIVER_FAILED));

    // acquisition
    do begin
      repeat (5000) @(posedge clk);
      poll(status);
    end while (int'(status[2:0]) != ST_TRACK && cycle - start_cycle < track_limit);
    if (int'(status[2:0]) != ST_TRACK) begin
      fail($sformatf("no TRACK within %0d cycles of the reset", track_limit));
      finish_test();
    end
    track_cycle = cycle - start_cycle;

    // frames
    do begin
      repeat (20000) @(posedge clk);
      poll(status);
      drain();
    end while (gbm_sb_matched(link) < frames_wanted && cycle - start_cycle - track_cycle < frame_limit);
    last_frame_cycle = cycle - start_cycle;
    repeat (20000) @(posedge clk);
    drain();
    if (gbm_sb_matched(link) < frames_wanted)
      fail($sformatf("%0d of %0d frames delivered within %0d cycles of TRACK", gbm_sb_matched(link), frames_wanted,
                     frame_limit));

    // counters against the records
    apb.read(ch_reg(0, REG_CH_CNT_FRAMES), count_frames);
    apb.read(ch_reg(0, REG_CH_CNT_CRC_FAIL), count_crc);
    apb.read(ch_reg(0, REG_CH_CNT_HDR_FAIL), count_hdr);
    apb.read(ch_reg(0, REG_CH_CNT_DROP_SLOT), count_slot);
    apb.read(ch_reg(0, REG_CH_CNT_DROP_LOCK), count_lock);
    apb.read(ch_reg(0, REG_CH_CNT_DROP_FAIL), count_fail);
    apb.read(REG_RING_DROP0, ring_drop);
    if (count_fail != 0) fail($sformatf("CNT_DROP_FAIL %0d with DELIVER_FAILED set", count_fail));
    if (count_crc < crc_records || count_crc > crc_records + count_slot + ring_drop)
      fail($sformatf("CNT_CRC_FAIL %0d, %0d records with a failed CRC, %0d slot and %0d ring drops", count_crc,
                     crc_records, count_slot, ring_drop));
    if (count_hdr < header_records || count_hdr > header_records + count_slot + ring_drop)
      fail($sformatf("CNT_HDR_FAIL %0d, %0d records with a failed header", count_hdr, header_records));
    if (count_frames < good_records || count_frames > ring_records[RING_CH0] + count_slot + ring_drop)
      fail($sformatf("CNT_FRAMES %0d, %0d good and %0d records in all", count_frames, good_records,
                     ring_records[RING_CH0]));
    // A frame sent while the channel was out of TRACK or frame sync was
    // relocking is never seen, so no drop counter explains it.
    begin
      int drops;
      drop_count(0, drops);
      if (in_outage) outage_frames += int'((cycle - outage_start) / FRAME_CYCLES) + 2;
      if (gbm_sb_errors(link) != 0) fail($sformatf("%0d records never sent or repeated", gbm_sb_errors(link)));
      if (gbm_sb_missing(link) > drops + outage_frames)
        fail($sformatf("%0d frames missing inside the run, drop counters say %0d and losses of lock %0d",
                       gbm_sb_missing(link), drops, outage_frames));
    end

    $display("chip SNR %0.1f dB: TRACK after %0d cycles, first frame after %0d, frame %0d after %0d", chip_snr_db,
             track_cycle, first_frame_cycle - start_cycle, frames_wanted, last_frame_cycle);
    $display("records %0d (good %0d, failed CRC %0d, failed header %0d), frames matched %0d, missing %0d",
             ring_records[RING_CH0], good_records, crc_records, header_records, gbm_sb_matched(link),
             gbm_sb_missing(link));
    $display("losses of lock %0d, frames allowed for them %0d", lock_losses, outage_frames);
    $display("CNT_FRAMES %0d CNT_CRC_FAIL %0d CNT_HDR_FAIL %0d CNT_DROP_SLOT %0d CNT_DROP_LOCK %0d RING_DROP %0d",
             count_frames, count_crc, count_hdr, count_slot, count_lock, ring_drop);
    finish_test();
  end
endmodule
