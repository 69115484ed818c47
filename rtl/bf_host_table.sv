module bf_host_table
  import bf_mem_array_pkg::*;
#(
  parameter int ROW_W = 708,
  parameter int BUCKETS = 5120,
  localparam int BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
  localparam int GROUPS = array_groups(((ROW_W + 63) / 64) * 72, BUCKETS)
) (
  input  logic clk,
  input  logic rst_n,
  output logic init_done,

  // lookup read, cycle 4, and the slot one cycle ahead
  input  logic lookup_read_c4,
  input  logic [GROUPS-1:0][1:0][BUCKET_W-1:0] lookup_bucket_c4,
  input  logic slot_c3,

  // scrubber in the slots the builder leaves free
  input  logic scrub_enable,
  output logic scrub_pass_begin,

  // builder rows
  input  logic [1:0] access_valid,
  input  logic [1:0] access_write,
  input  logic [1:0][BUCKET_W-1:0] access_bucket,
  input  logic [1:0][ROW_W-1:0] access_row,
  output logic [1:0] access_done,
  output logic [1:0] return_valid,

  // corrected rows, cycle 6, for lookups and builder reads alike
  output logic [1:0] read_c6,
  output logic [1:0][ROW_W-1:0] row_c6,
  output logic [1:0] corrected_c6,
  output logic [1:0] uncorrectable_c6,
  output logic [1:0][BUCKET_W-1:0] bucket_c6
);

  localparam int GRANULES = (ROW_W + 63) / 64;
  localparam int DATA_W = GRANULES * 64;
  localparam int CODE_W = GRANULES * 72;

  // sweep after reset, both ways every cycle
  logic [BUCKET_W-1:0] sweep_q;
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == BUCKET_W'(BUCKETS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // The bank inputs of the slot are chosen and registered in the cycle before it, so the
  // builder's valid and the scrubber's choice never reach the macro pins in the slot itself. An
  // access is therefore taken only when it was already offered in the cycle before the slot.
  logic [1:0] take;
  logic scrub_read;
  logic scrub_write;
  logic scrub_way;
  logic [BUCKET_W-1:0] scrub_bucket;
  logic scrub_pass_begin_c3;
  logic [1:0] scrub_read_c5_q;
  logic [1:0] scrub_read_c6_q;
  logic [1:0] build_write;
  logic [DATA_W-1:0] scrub_data;
  logic [CODE_W-1:0] scrub_code;
  logic [CODE_W-1:0] scrub_code_q;

  assign take = {2{slot_c3 && init_done_q}} & access_valid;
  assign build_write = take & access_write;

  bf_row_scrub #(
    .BANKS(2),
    .BUCKETS(BUCKETS)
  ) u_scrub (
    .clk(clk),
    .rst_n(rst_n),
    .enable(scrub_enable && init_done_q),
    .slot(slot_c3),
    .bank_busy(access_valid),
    .build_write(build_write),
    .build_write_bucket(access_bucket),
    .return_valid(|scrub_read_c6_q),
    .return_corrected(|(scrub_read_c6_q & corrected_c6)),
    .scrub_read(scrub_read),
    .scrub_write(scrub_write),
    .scrub_bank(scrub_way),
    .scrub_bucket(scrub_bucket),
    .scrub_pass_begin(scrub_pass_begin_c3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pass_begin <= 1'b0;
    end else begin
      scrub_pass_begin <= scrub_pass_begin_c3;
    end
  end

  // Every scrub read loads the code of its corrected row. A held write-back is never replaced,
  // because the scrubber reads no row while one is pending.
  assign scrub_data = DATA_W'(row_c6[scrub_read_c6_q[1]]);

  for (genvar g = 0; g < GRANULES; g++) begin : g_scrub_encode
    bf_secded_enc #(
      .DATA_W(64)
    ) u_enc (
      .data(scrub_data[g*64+:64]),
      .code(scrub_code[g*72+:72])
    );
  end

  always_ff @(posedge clk) begin
    if (scrub_read_c6_q != '0) begin
      scrub_code_q <= scrub_code;
    end
  end

  // read tracking, cycles 5 and 6
  logic [1:0] read_c5_q;
  logic [1:0] build_read_c5_q;
  logic [1:0][BUCKET_W-1:0] bucket_c5_q;
  logic [1:0] read_c6_q;
  logic [1:0] build_read_c6_q;
  logic [1:0] corrected_q;
  logic [1:0] uncorrectable_q;

  for (genvar w = 0; w < 2; w++) begin : g_way
    logic scrub_here;
    logic take_q;
    logic slot_enable_q;
    logic slot_write_q;
    logic scrub_read_q;
    logic scrub_write_q;
    logic [BUCKET_W-1:0] slot_addr_q;
    logic slot_enable_d;
    logic slot_write_d;
    logic enable;
    logic write;
    logic [BUCKET_W-1:0] addr;
    logic [DATA_W-1:0] write_data;
    logic [CODE_W-1:0] write_code;
    logic [CODE_W-1:0] wdata;
    logic [CODE_W-1:0] rdata;
    logic [DATA_W-1:0] read_data;
    logic [GRANULES-1:0] granule_corrected;
    logic [GRANULES-1:0] granule_uncorrectable;
    logic [GROUPS-1:0] group_enable;
    logic [GROUPS-1:0] group_write;
    logic [GROUPS-1:0][BUCKET_W-1:0] group_addr;

    // Every group of macros takes its own copy of the slot registers, loaded with them, because
    // one register cannot drive the pins of the whole table in a cycle. The keep stops synthesis
    // from joining the copies again.
    (* keep *) logic [GROUPS-1:0] group_slot_enable_q;
    (* keep *) logic [GROUPS-1:0] group_slot_write_q;
    (* keep *) logic [GROUPS-1:0][BUCKET_W-1:0] group_slot_addr_q;
    (* keep *) logic [GROUPS-1:0] group_init_done_q;

    // slot choice, cycle 3: the builder, else the scrubber
    assign scrub_here = (scrub_read || scrub_write) && scrub_way == 1'(w);
    assign slot_enable_d = take[w] || scrub_here;
    assign slot_write_d = build_write[w] || (scrub_write && scrub_way == 1'(w));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        take_q <= 1'b0;
        slot_enable_q <= 1'b0;
        slot_write_q <= 1'b0;
        scrub_read_q <= 1'b0;
        scrub_write_q <= 1'b0;
        group_slot_enable_q <= '0;
        group_slot_write_q <= '0;
        group_init_done_q <= '0;
      end else begin
        take_q <= take[w];
        slot_enable_q <= slot_enable_d;
        slot_write_q <= slot_write_d;
        scrub_read_q <= scrub_read && scrub_way == 1'(w);
        scrub_write_q <= scrub_write && scrub_way == 1'(w);
        group_slot_enable_q <= {GROUPS{slot_enable_d}};
        group_slot_write_q <= {GROUPS{slot_write_d}};
        group_init_done_q <= {GROUPS{init_done_q || sweep_q == BUCKET_W'(BUCKETS - 1)}};
      end
    end

    // the copies load every cycle, so no hold mux hangs on their outputs
    always_ff @(posedge clk) begin
      if (slot_enable_d) begin
        slot_addr_q <= take[w] ? access_bucket[w] : scrub_bucket;
      end
      group_slot_addr_q <= {GROUPS{take[w] ? access_bucket[w] : scrub_bucket}};
    end

    // bank port, cycle 4: the reset sweep, else the slot, else a lookup
    assign enable = !init_done_q || slot_enable_q || lookup_read_c4;
    assign write = !init_done_q || slot_write_q;
    assign addr = !init_done_q ? sweep_q :
                  slot_enable_q ? slot_addr_q :
                  lookup_bucket_c4[0][w];
    assign write_data = DATA_W'(access_row[w]);
    assign wdata = !init_done_q ? '0 :
                   scrub_write_q ? scrub_code_q :
                   write_code;
    assign access_done[w] = take_q;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      assign group_enable[g] = !group_init_done_q[g] || group_slot_enable_q[g] || lookup_read_c4;
      assign group_write[g] = !group_init_done_q[g] || group_slot_write_q[g];
      assign group_addr[g] = !group_init_done_q[g] ? sweep_q :
                             group_slot_enable_q[g] ? group_slot_addr_q[g] :
                             lookup_bucket_c4[g][w];
    end

    for (genvar g = 0; g < GRANULES; g++) begin : g_granule
      bf_secded_enc #(
        .DATA_W(64)
      ) u_enc (
        .data(write_data[g*64+:64]),
        .code(write_code[g*72+:72])
      );

      bf_secded_dec #(
        .DATA_W(64)
      ) u_dec (
        .code(rdata[g*72+:72]),
        .data(read_data[g*64+:64]),
        .corrected(granule_corrected[g]),
        .uncorrectable(granule_uncorrectable[g])
      );
    end

    bf_mem_array #(
      .WIDTH(CODE_W),
      .DEPTH(BUCKETS)
    ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .enable(group_enable),
      .write(group_write),
      .addr(group_addr),
      .wdata(wdata),
      .rdata(rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_c5_q[w] <= 1'b0;
        build_read_c5_q[w] <= 1'b0;
        read_c6_q[w] <= 1'b0;
        build_read_c6_q[w] <= 1'b0;
        scrub_read_c5_q[w] <= 1'b0;
        scrub_read_c6_q[w] <= 1'b0;
      end else begin
        scrub_read_c5_q[w] <= scrub_read_q;
        scrub_read_c6_q[w] <= scrub_read_c5_q[w];
        read_c5_q[w] <= init_done_q && enable && !write;
        build_read_c5_q[w] <= take_q && !slot_write_q;
        read_c6_q[w] <= read_c5_q[w];
        build_read_c6_q[w] <= build_read_c5_q[w];
      end
    end

    always_ff @(posedge clk) begin
      if (init_done_q && enable && !write) begin
        bucket_c5_q[w] <= addr;
      end
      if (read_c5_q[w]) begin
        row_c6[w] <= read_data[ROW_W-1:0];
        bucket_c6[w] <= bucket_c5_q[w];
        corrected_q[w] <= |granule_corrected;
        uncorrectable_q[w] <= |granule_uncorrectable;
      end
    end

    // the pad above the row reads back as written, zero
    if (DATA_W > ROW_W) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_data[DATA_W-1:ROW_W];
    end
  end

  assign return_valid = build_read_c6_q;
  assign read_c6 = read_c6_q;
  assign corrected_c6 = corrected_q & ~uncorrectable_q & read_c6_q;
  assign uncorrectable_c6 = uncorrectable_q & read_c6_q;

endmodule
