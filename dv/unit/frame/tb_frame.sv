`timescale 1ns / 1ps

module tb_frame;
  import bf_pkg::*;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int OUTCOME_LIMIT = 8;
  localparam int TX_FRAMES = 300;
  localparam int RX_BURSTS = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic tx_valid = 0, tx_ready;
  frame_t tx_frame = '0;
  logic m_tvalid, m_tready = 0, m_tlast;
  logic [63:0] m_tdata;
  logic s_tvalid = 0, s_tready, s_tlast = 0;
  logic [63:0] s_tdata = '0;
  logic rx_ready;
  logic rx_valid;
  frame_t rx_frame;
  logic crc_error;

  bf_csr_frame dut (
      .clk(clk),
      .rst_n(rst_n),
      .tpc_frame_tx_valid(tx_valid),
      .tpc_frame_tx(tx_frame),
      .frame_tpc_tx_ready(tx_ready),
      .m_fab_tvalid(m_tvalid),
      .m_fab_tready(m_tready),
      .m_fab_tdata(m_tdata),
      .m_fab_tlast(m_tlast),
      .tpc_frame_rx_ready(rx_ready),
      .s_fab_tvalid(s_tvalid),
      .s_fab_tready(s_tready),
      .s_fab_tdata(s_tdata),
      .s_fab_tlast(s_tlast),
      .frame_tpc_rx_valid(rx_valid),
      .frame_tpc_rx(rx_frame),
      .frame_csr_crc_error(crc_error)
  );

  int errors = 0;
  int cycle = 0;

  // the commit unit is ready from the second edge out of reset, and here it also pauses at random
  logic [1:0] ready_shift;
  int pause_percent = 0;
  logic pause = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_shift <= '0;
    else ready_shift <= {ready_shift[0], 1'b1};
  end
  always @(negedge clk) pause <= $urandom_range(0, 99) < pause_percent;
  assign rx_ready = ready_shift[1] && !pause;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $finish;
    end
  end

  // crc-32 of ieee 802.3, one bit at a time, bytes least significant first
  function automatic logic [31:0] crc_of_beats(input logic [63:0] beats[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (beats[i]) begin
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        crc = crc ^ {24'd0, beats[i][8*byte_index+:8]};
        for (int bit_index = 0; bit_index < 8; bit_index++)
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] crc_of_text(input string text);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < text.len(); index++) begin
      crc = crc ^ {24'd0, text[index]};
      for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic frame_t random_frame();
    frame_t value;
    logic [FRAME_BEATS*FRAME_W-1:0] bits;
    for (int index = 0; index < FRAME_BEATS * 2; index++) bits[32*index+:32] = $urandom;
    value = frame_t'(bits);
    return value;
  endfunction

  function automatic void frame_beats(input frame_t value, output logic [63:0] beats[$]);
    beats.delete();
    beats.push_back(64'(value.header));
    beats.push_back(value.incarnation);
    beats.push_back(value.peer_incarnation);
    beats.push_back(64'(value.info));
    beats.push_back(value.time_ns);
  endfunction

  // transmit side: source of frames and a sink with its own back-pressure
  logic [63:0] tx_expected[$];
  int tx_sent = 0, tx_beats = 0, tx_frames_seen = 0, tx_stalls = 0;
  int tx_gap = 4;
  int ready_percent = 70;
  bit tx_run = 0;
  int tx_sink_beat = 0;
  bit tx_taken = 0;

  task automatic expect_frame(input frame_t value);
    logic [63:0] beats[$];
    frame_beats(value, beats);
    foreach (beats[i]) tx_expected.push_back(beats[i]);
    tx_expected.push_back({32'd0, crc_of_beats(beats)});
  endtask

  always @(negedge clk) begin
    #3;
    if (!rst_n) begin
      tx_expected.delete();
      tx_sink_beat = 0;
    end
    if (tx_taken) tx_valid = 0;
    if (!tx_valid && tx_run && $urandom_range(0, tx_gap) == 0) begin
      tx_frame = random_frame();
      tx_valid = 1;
    end
    tx_taken = tx_valid && tx_ready && rst_n;
    if (tx_taken) begin
      expect_frame(tx_frame);
      tx_sent++;
    end
    if (tx_valid && !tx_ready) tx_stalls++;
    m_tready = $urandom_range(0, 99) < ready_percent;
    if (m_tvalid && m_tready) begin
      tx_beats++;
      if (tx_expected.size() == 0) fail("transmit beat with no frame behind it");
      else begin
        if (m_tdata !== tx_expected[0])
          fail($sformatf(
               "transmit beat %0d is %h, expected %h", tx_sink_beat, m_tdata, tx_expected[0]));
        void'(tx_expected.pop_front());
      end
      if (m_tlast !== (tx_sink_beat == FRAME_BEATS))
        fail($sformatf("tlast %b on beat %0d", m_tlast, tx_sink_beat));
      tx_sink_beat = (tx_sink_beat == FRAME_BEATS) ? 0 : tx_sink_beat + 1;
      if (m_tlast) tx_frames_seen++;
    end
  end

  // the transmit beat may not change while it waits
  logic held_valid = 0;
  logic [63:0] held_data;
  logic held_last;
  always @(negedge clk) begin
    #4;
    if (rst_n && held_valid && (!m_tvalid || m_tdata !== held_data || m_tlast !== held_last))
      fail("transmit beat changed before it was taken");
    held_valid = m_tvalid && !m_tready && rst_n;
    held_data  = m_tdata;
    held_last  = m_tlast;
  end

  // receive side: bursts of beats with tlast on their last beat
  typedef enum {
    BURST_GOOD,
    BURST_BAD_CRC,
    BURST_BAD_UPPER,
    BURST_SHORT,
    BURST_LONG,
    BURST_LATE_LAST
  } burst_e;

  logic [63:0] burst_beats[$];
  frame_t burst_frame;
  int burst_kind_count[6];

  // stream model: beats taken since reset, cut at tlast, one outcome a segment
  logic [63:0] rx_segment[$];
  typedef struct {
    bit good;
    frame_t value;
  } outcome_t;
  outcome_t rx_outcomes[$];
  int rx_good = 0, rx_bad = 0, rx_wait = 0;

  task automatic model_take(input logic [63:0] data, input logic last);
    logic [63:0] body[$];
    outcome_t outcome;
    rx_segment.push_back(data);
    outcome.good  = 0;
    outcome.value = '0;

    // a segment already too long is known to be bad before its tlast
    if (!last) begin
      if (rx_segment.size() == FRAME_BEATS + 1) rx_outcomes.push_back(outcome);
      return;
    end
    if (rx_segment.size() > FRAME_BEATS + 1) begin
      rx_segment.delete();
      return;
    end

    if (rx_segment.size() == FRAME_BEATS + 1) begin
      for (int index = 0; index < FRAME_BEATS; index++) body.push_back(rx_segment[index]);
      if (rx_segment[FRAME_BEATS] == {32'd0, crc_of_beats(body)}) begin
        outcome.good = 1;
        for (int index = 0; index < FRAME_BEATS; index++)
        outcome.value[64*index+:64] = rx_segment[index];
      end
    end
    rx_outcomes.push_back(outcome);
    rx_segment.delete();
  endtask

  // outcomes are checked in order
  always @(negedge clk) begin
    if (!rst_n) begin
      rx_outcomes.delete();
      rx_segment.delete();
      if (rx_valid || crc_error) fail("receive output in reset");
    end else begin
      if (rx_valid || crc_error) begin
        rx_wait = 0;
        if (rx_outcomes.size() == 0) fail("receive outcome with no frame behind it");
        else begin
          if (rx_valid && !rx_outcomes[0].good) fail("bad frame delivered");
          if (crc_error && rx_outcomes[0].good) fail("good frame dropped");
          if (rx_valid && rx_frame !== rx_outcomes[0].value)
            fail("delivered frame differs from the one sent");
          if (rx_valid) rx_good++;
          if (crc_error) rx_bad++;
          void'(rx_outcomes.pop_front());
        end
      end else if (rx_outcomes.size() != 0) begin
        rx_wait++;
        if (rx_wait > OUTCOME_LIMIT) begin
          fail("receive outcome missing");
          void'(rx_outcomes.pop_front());
          rx_wait = 0;
        end
      end
    end
  end

  task automatic make_burst(input burst_e kind);
    logic [63:0] beats[$];
    int position;
    burst_frame = random_frame();
    frame_beats(burst_frame, beats);
    beats.push_back({32'd0, crc_of_beats(beats)});
    case (kind)
      BURST_BAD_CRC: begin
        position = $urandom_range(0, FRAME_BEATS);
        if (position == FRAME_BEATS) beats[position] ^= 64'(1) << $urandom_range(0, 31);
        else beats[position] ^= 64'(1) << $urandom_range(0, 63);
      end
      BURST_BAD_UPPER: beats[FRAME_BEATS] ^= 64'(1) << $urandom_range(32, 63);
      BURST_SHORT: while (beats.size() > $urandom_range(1, FRAME_BEATS)) void'(beats.pop_back());
      BURST_LONG, BURST_LATE_LAST: begin
        position = $urandom_range(1, 3);
        repeat (position) beats.push_back({$urandom, $urandom});
      end
      default: ;
    endcase
    burst_beats = beats;
  endtask

  int rx_gap = 2;

  task automatic send_burst(input burst_e kind);
    make_burst(kind);
    burst_kind_count[kind]++;
    foreach (burst_beats[i]) begin
      while ($urandom_range(
          0, 99
      ) < 100 / (rx_gap + 2) * rx_gap) begin
        @(negedge clk);
        #1;
        s_tvalid = 0;
      end
      s_tvalid = 1;
      s_tdata  = burst_beats[i];
      s_tlast  = (i == burst_beats.size() - 1);
      forever begin
        @(negedge clk);
        #1;
        if (s_tready_seen) break;
      end
      s_tvalid = 0;
    end
  endtask

  // the model takes a beat when the design could, so reset cuts both the same way
  logic s_tready_seen;
  always @(posedge clk) begin
    s_tready_seen <= s_tvalid && s_tready;
    if (s_tvalid && s_tready) model_take(s_tdata, s_tlast);
  end

  task automatic send_random_bursts(input int count);
    int pick;
    burst_e kind;
    for (int index = 0; index < count; index++) begin
      pick = $urandom_range(0, 99);
      if (pick < 50) kind = BURST_GOOD;
      else if (pick < 65) kind = BURST_BAD_CRC;
      else if (pick < 72) kind = BURST_BAD_UPPER;
      else if (pick < 86) kind = BURST_SHORT;
      else kind = BURST_LONG;
      send_burst(kind);
      rx_gap = $urandom_range(0, 3);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    int waited;
    tx_run = 0;
    waited = 0;
    while ((tx_valid || tx_expected.size() != 0 || rx_outcomes.size() != 0) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (tx_expected.size() != 0)
      fail($sformatf("%0d transmit beats never came", tx_expected.size()));
    if (rx_outcomes.size() != 0)
      fail($sformatf("%0d receive outcomes never came", rx_outcomes.size()));
  endtask

  initial begin
    if (crc_of_text("123456789") !== 32'hCBF4_3926)
      fail("testbench crc differs from the standard check value");

    // a frame on each side offered through reset: transmit is taken at the first edge out of it,
    // receive waits until the commit unit is ready
    #1;
    rst_n = 0;
    burst_frame = random_frame();
    tx_frame = random_frame();
    tx_valid = 1;
    make_burst(BURST_GOOD);
    s_tvalid = 1;
    s_tdata  = burst_beats[0];
    s_tlast  = 0;
    repeat (4) begin
      @(negedge clk);
      if (tx_ready || s_tready || m_tvalid) fail("ready or valid in reset");
    end
    #1;
    rst_n = 1;
    #1;
    if (!tx_ready) fail("transmit side not ready in the first cycle out of reset");
    for (int index = 0; index < 2; index++) begin
      if (s_tready) fail($sformatf("receive side ready in cycle %0d out of reset, before the commit unit", index + 1));
      @(negedge clk);
      if (index == 0 && !m_tvalid) fail("transmit frame offered through reset not taken at the first edge");
      #1;
    end
    if (!s_tready) fail("receive side not ready in the third cycle out of reset");
    @(negedge clk);
    #2;
    for (int index = 1; index < burst_beats.size(); index++) begin
      s_tdata = burst_beats[index];
      s_tlast = (index == burst_beats.size() - 1);
      @(negedge clk);
      #2;
    end
    s_tvalid = 0;
    wait_cycles(OUTCOME_LIMIT);
    if (rx_good != 1) fail("frame offered through reset not delivered");
    drain();

    // random traffic both ways with back-pressure
    tx_run = 1;
    fork
      send_random_bursts(RX_BURSTS / 2);
      begin
        pause_percent = 20;
        ready_percent = 100;
        wait_cycles(400);
        ready_percent = 30;
        wait_cycles(400);
        ready_percent = 5;
        wait_cycles(400);
        ready_percent = 70;
        pause_percent = 0;
      end
    join
    drain();

    // every kind of bad burst, back to back
    for (int index = 0; index < 20; index++) begin
      rx_gap = 0;
      send_burst(BURST_GOOD);
      send_burst(BURST_BAD_CRC);
      send_burst(BURST_BAD_UPPER);
      send_burst(BURST_SHORT);
      send_burst(BURST_LATE_LAST);
      send_burst(BURST_LONG);
      send_burst(BURST_GOOD);
    end
    drain();

    // reset in the middle of traffic, then the same again
    tx_run = 1;
    fork
      begin
        send_random_bursts(40);
      end
      begin
        wait_cycles($urandom_range(30, 90));
        #1;
        rst_n = 0;
        wait_cycles(3);
        if (tx_ready || s_tready || m_tvalid) fail("ready or valid in a later reset");
        #1;
        rst_n = 1;
      end
    join
    fork
      send_random_bursts(RX_BURSTS / 2 - 40);
      wait (tx_sent > TX_FRAMES);
    join
    drain();

    if (rx_good == 0 || rx_bad == 0) fail("receive side saw only one kind of outcome");
    if (tx_stalls == 0) fail("transmit back-pressure never reached the frame port");
    $display("transmit frames %0d, beats %0d, receive good %0d, dropped %0d, kinds %p",
             tx_frames_seen, tx_beats, rx_good, rx_bad, burst_kind_count);
    if (errors == 0) $display("RESULT: PASS tb_frame");
    else $display("RESULT: FAIL tb_frame (%0d errors)", errors);
    $finish;
  end

endmodule
