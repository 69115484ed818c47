module bf_acl_tuple
  import bf_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic        [ACL_WAYS-1:0]                    ram_enable,
    input  logic        [ACL_WAYS-1:0]                    ram_write,
    input  logic        [ACL_WAYS-1:0][ACL_BUCKET_W-1:0]  ram_addr,
    input  logic        [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] ram_wdata,
    input  logic                                          lookup_c6,
    input  logic                                          epoch_c6,
    input  acl_key_t                                      key_c6,
    input  logic        [ACL_WAYS-1:0]                    slot_read_c6,
    output acl_row_t    [ACL_WAYS-1:0]                    slot_row_c6,
    output logic        [ACL_WAYS-1:0]                    row_corrected_c6,
    output logic        [ACL_WAYS-1:0]                    row_uncorrectable_c6,
    output logic        [ACL_WAYS-1:0]                    read_c6,
    output logic        [ACL_WAYS-1:0][ACL_BUCKET_W-1:0]  addr_c6,
    output logic                                          hit_c7,
    output acl_half_t                                     half_c7
);

  localparam int ENTRIES = ACL_WAYS * ACL_SLOTS;

  acl_row_t [ACL_WAYS-1:0] row_c6;
  logic [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] code_c6;
  logic [ACL_WAYS-1:0][ACL_GRANULES-1:0] granule_corrected_c6;
  logic [ACL_WAYS-1:0][ACL_GRANULES-1:0] granule_uncorrectable_c6;

  // bucket rows, one bank per way
  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
    logic [ACL_ROW_DATA_W-1:0] data;

    bf_ram_sp #(
        .WIDTH(ACL_ROW_CODE_W),
        .DEPTH(ACL_BUCKETS)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable[w]),
        .write(ram_write[w]),
        .addr(ram_addr[w]),
        .wdata(ram_wdata[w]),
        .rdata(code_c6[w])
    );

    for (genvar g = 0; g < ACL_GRANULES; g++) begin : g_granule
      bf_secded_dec #(
          .DATA_W(GRANULE_DATA_W)
      ) u_dec (
          .code(code_c6[w][g*GRANULE_CODE_W+:GRANULE_CODE_W]),
          .data(data[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
          .corrected(granule_corrected_c6[w][g]),
          .uncorrectable(granule_uncorrectable_c6[w][g])
      );
    end

    assign row_c6[w] = acl_row_t'(data);
    assign slot_row_c6[w] = slot_read_c6[w] ? row_c6[w] : '0;
    assign row_corrected_c6[w] = |granule_corrected_c6[w];
    assign row_uncorrectable_c6[w] = |granule_uncorrectable_c6[w];
  end

  // which banks read in cycle 5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_c6 <= '0;
    end else begin
      read_c6 <= ram_enable & ~ram_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      if (ram_enable[w]) begin
        addr_c6[w] <= ram_addr[w];
      end
    end
  end

  // key compare on every entry of both buckets
  acl_entry_t [ENTRIES-1:0] entry_c6;
  logic [ENTRIES-1:0] entry_hit_c6;
  logic hit_c6;
  acl_half_t half_c6;

  always_comb begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      for (int s = 0; s < ACL_SLOTS; s++) begin
        entry_c6[w*ACL_SLOTS+s] = row_c6[w].entry[s];
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_hit_c6[e] = entry_c6[e].half[epoch_c6].valid && entry_c6[e].key == key_c6;
    end
  end

  // a key sits in at most one slot, or in two during a move with equal halves, so the first
  // hit is taken
  always_comb begin
    hit_c6  = 1'b0;
    half_c6 = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (entry_hit_c6[e]) begin
        hit_c6  = 1'b1;
        half_c6 = entry_c6[e].half[epoch_c6];
      end
    end
  end

  // tuple result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_c7 <= 1'b0;
    end else begin
      hit_c7 <= lookup_c6 && hit_c6;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_c6) begin
      half_c7 <= half_c6;
    end
  end

endmodule
