module bf_build_host_log #(
  parameter int BUCKETS = 5120,
  parameter int DEPTH = 2048,
  localparam int BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
  input  logic clk,
  input  logic rst_n,

  // rows written by the installer
  input  logic touch_valid,
  input  logic touch_way,
  input  logic [BUCKET_W-1:0] touch_bucket,
  output logic overflow,

  // replay as sync ops
  input  logic start,
  output logic busy,
  output logic sync_valid,
  output logic sync_way,
  output logic [BUCKET_W-1:0] sync_bucket,
  input  logic sync_ready,
  input  logic sync_done
);

  localparam int ENTRY_W = BUCKET_W + 1;

  typedef enum logic [1:0] {
    L_IDLE,
    L_NEXT,
    L_ISSUE,
    L_WAIT
  } log_state_e;

  log_state_e state_q;
  logic lost_q;
  logic sweep_q;
  logic [ENTRY_W-1:0] row_q;
  logic [ENTRY_W-1:0] sweep_row_q;
  logic log_full;
  logic log_empty;
  logic log_pop;
  logic [ENTRY_W-1:0] log_data;
  logic [$clog2(DEPTH):0] log_count;
  logic sweep_last;

  bf_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH)
  ) u_log (
    .clk(clk),
    .rst_n(rst_n),
    .push(touch_valid && !log_full),
    .push_data({touch_way, touch_bucket}),
    .full(log_full),
    .pop(log_pop),
    .pop_data(log_data),
    .empty(log_empty),
    .count(log_count)
  );

  // a lost entry turns the replay into a sync of every row
  assign overflow = lost_q;
  assign sweep_last = sweep_row_q == {1'b1, BUCKET_W'(BUCKETS - 1)};
  assign log_pop = state_q == L_NEXT && !log_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= L_IDLE;
      lost_q <= 1'b0;
      sweep_q <= 1'b0;
      sweep_row_q <= '0;
    end else begin
      if (touch_valid && log_full) begin
        lost_q <= 1'b1;
      end

      case (state_q)
        L_IDLE: begin
          if (start) begin
            state_q <= L_NEXT;
            sweep_q <= lost_q;
            sweep_row_q <= '0;
          end
        end
        L_NEXT: begin
          if (!log_empty || sweep_q) begin
            state_q <= L_ISSUE;
          end else if (log_count == '0) begin
            state_q <= L_IDLE;
            lost_q <= 1'b0;
          end
          if (log_empty && sweep_q) begin
            if (sweep_last) begin
              sweep_q <= 1'b0;
            end
            sweep_row_q <= (sweep_row_q[BUCKET_W-1:0] == BUCKET_W'(BUCKETS - 1)) ?
                           {1'b1, BUCKET_W'(0)} : sweep_row_q + 1'b1;
          end
        end
        L_ISSUE: begin
          if (sync_ready) begin
            state_q <= L_WAIT;
          end
        end
        L_WAIT: begin
          if (sync_done) begin
            state_q <= L_NEXT;
          end
        end
        default: state_q <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == L_NEXT) begin
      row_q <= log_empty ? sweep_row_q : log_data;
    end
  end

  assign busy = state_q != L_IDLE;
  assign sync_valid = state_q == L_ISSUE;
  assign {sync_way, sync_bucket} = row_q;

endmodule
