module bf_csr_frame
  import bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // transmit
    input logic tpc_frame_tx_valid,
    input frame_t tpc_frame_tx,
    output logic frame_tpc_tx_ready,
    output logic m_fab_tvalid,
    input logic m_fab_tready,
    output logic [FRAME_W-1:0] m_fab_tdata,
    output logic m_fab_tlast,

    // receive
    input logic tpc_frame_rx_ready,
    input logic s_fab_tvalid,
    output logic s_fab_tready,
    input logic [FRAME_W-1:0] s_fab_tdata,
    input logic s_fab_tlast,
    output logic frame_tpc_rx_valid,
    output frame_t frame_tpc_rx,
    output logic frame_csr_crc_error
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int INDEX_W = $clog2(FRAME_BEATS + 1);
  localparam logic [INDEX_W-1:0] LAST_DATA = INDEX_W'(FRAME_BEATS - 1);
  localparam logic [INDEX_W-1:0] CRC_BEAT = INDEX_W'(FRAME_BEATS);

  // transmit
  logic tx_active_q;
  logic tx_valid_q;
  logic tx_last_q;
  logic [FRAME_W-1:0] tx_data_q;
  logic [INDEX_W-1:0] tx_index_q;
  logic [FRAME_BEATS-2:0][FRAME_W-1:0] tx_rest_q;
  logic [31:0] tx_crc_q;
  logic [31:0] tx_crc_in;
  logic [FRAME_W-1:0] tx_crc_data;
  logic [31:0] tx_crc_next;
  logic tx_accept;
  logic tx_advance;

  assign frame_tpc_tx_ready = rst_n && !tx_active_q;
  assign tx_accept = tpc_frame_tx_valid && !tx_active_q;
  assign tx_advance = tx_valid_q && m_fab_tready;

  assign tx_crc_in = tx_accept ? CRC_INIT : tx_crc_q;
  assign tx_crc_data = tx_accept ? tpc_frame_tx[FRAME_W-1:0] : tx_rest_q[0];

  bf_crc32 u_tx_crc (
      .crc(tx_crc_in),
      .data(tx_crc_data),
      .crc_next(tx_crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active_q <= 1'b0;
      tx_valid_q  <= 1'b0;
      tx_last_q   <= 1'b0;
      tx_index_q  <= '0;
    end else if (tx_accept) begin
      tx_active_q <= 1'b1;
      tx_valid_q  <= 1'b1;
      tx_last_q   <= 1'b0;
      tx_index_q  <= '0;
    end else if (tx_advance) begin
      if (tx_index_q == CRC_BEAT) begin
        tx_active_q <= 1'b0;
        tx_valid_q  <= 1'b0;
        tx_last_q   <= 1'b0;
      end else begin
        tx_last_q  <= tx_index_q == LAST_DATA;
        tx_index_q <= tx_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_accept) begin
      tx_data_q <= tpc_frame_tx[FRAME_W-1:0];
      tx_rest_q <= tpc_frame_tx[FRAME_BEATS*FRAME_W-1:FRAME_W];
      tx_crc_q  <= tx_crc_next;
    end else if (tx_advance && tx_index_q == LAST_DATA) begin
      tx_data_q <= {32'd0, ~tx_crc_q};
    end else if (tx_advance && tx_index_q != CRC_BEAT) begin
      tx_data_q <= tx_rest_q[0];
      tx_rest_q <= {FRAME_W'(0), tx_rest_q[FRAME_BEATS-2:1]};
      tx_crc_q  <= tx_crc_next;
    end
  end

  assign m_fab_tvalid = tx_valid_q;
  assign m_fab_tdata  = tx_data_q;
  assign m_fab_tlast  = tx_last_q;

  // receive, beats registered at the port first
  logic rx_valid_q;
  logic rx_last_q;
  logic [FRAME_W-1:0] rx_data_q;
  logic [INDEX_W-1:0] rx_index_q;
  logic rx_discard_q;
  logic [31:0] rx_crc_q;
  logic [31:0] rx_crc_next;
  logic [FRAME_BEATS-1:0][FRAME_W-1:0] rx_frame_q;
  logic rx_good_q;
  logic rx_error_q;
  logic rx_data_beat;

  // the commit unit's ready is a flop on the same reset, so it is also low while this port is in reset
  assign s_fab_tready = tpc_frame_rx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_valid_q <= 1'b0;
    else rx_valid_q <= s_fab_tvalid && tpc_frame_rx_ready;
  end

  always_ff @(posedge clk) begin
    if (s_fab_tvalid) begin
      rx_data_q <= s_fab_tdata;
      rx_last_q <= s_fab_tlast;
    end
  end

  bf_crc32 u_rx_crc (
      .crc(rx_index_q == '0 ? CRC_INIT : rx_crc_q),
      .data(rx_data_q),
      .crc_next(rx_crc_next)
  );

  assign rx_data_beat = rx_valid_q && !rx_discard_q && rx_index_q != CRC_BEAT && !rx_last_q;

  // a frame without tlast on its sixth beat is reported once, and the rest of it up to tlast is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_index_q <= '0;
      rx_discard_q <= 1'b0;
      rx_good_q <= 1'b0;
      rx_error_q <= 1'b0;
    end else begin
      rx_good_q  <= 1'b0;
      rx_error_q <= 1'b0;
      if (rx_valid_q) begin
        if (rx_discard_q) begin
          rx_discard_q <= !rx_last_q;
        end else if (rx_index_q != CRC_BEAT) begin
          if (rx_last_q) begin
            rx_error_q <= 1'b1;
            rx_index_q <= '0;
          end else begin
            rx_index_q <= rx_index_q + 1'b1;
          end
        end else begin
          rx_index_q <= '0;
          if (!rx_last_q) begin
            rx_error_q   <= 1'b1;
            rx_discard_q <= 1'b1;
          end else if (rx_data_q == {32'd0, ~rx_crc_q}) begin
            rx_good_q <= 1'b1;
          end else begin
            rx_error_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_data_beat) begin
      rx_crc_q   <= rx_crc_next;
      rx_frame_q <= {rx_data_q, rx_frame_q[FRAME_BEATS-1:1]};
    end
  end

  assign frame_tpc_rx_valid = rx_good_q;
  assign frame_tpc_rx = frame_t'(rx_frame_q);
  assign frame_csr_crc_error = rx_error_q;

endmodule
