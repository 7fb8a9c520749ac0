// Carry-save signed multiplier
module mz_csa_mul #(
    parameter  int unsigned A_W = 26,
    parameter  int unsigned B_W = 10,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic        [P_W-1:0] sum_o,
    output logic        [P_W-1:0] carry_o
);

  // One row per bit of b, and one for the +1 of the negated top row
  localparam int unsigned ROWS = B_W + 1;

  typedef logic [P_W-1:0] row_t;

  // Count the rows left after each level of 3:2 compressors
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (rows_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  row_t a_ext;
  row_t first_row[ROWS];

  assign a_ext = row_t'(a_i);

  // Form the rows. The top bit of b weighs -2^(B_W-1), so its row is
  // inverted and the last row adds the one that completes the negation.
  for (genvar bit_index = 0; bit_index < B_W; bit_index++) begin : g_row
    if (bit_index < B_W - 1) begin : g_plain
      assign first_row[bit_index] = b_i[bit_index] ? (a_ext << bit_index) : '0;
    end else begin : g_negated
      assign first_row[bit_index] = b_i[bit_index] ? ~(a_ext << bit_index) : '0;
    end
  end

  assign first_row[B_W] = row_t'(b_i[B_W-1]);

  // Compress three rows into two at each level, passing the rest on
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = rows_after(level);
    localparam int unsigned GROUPS = IN_ROWS / 3;
    localparam int unsigned OUT_ROWS = rows_after(level + 1);

    row_t in_row [ IN_ROWS];
    row_t out_row[OUT_ROWS];

    for (genvar index = 0; index < IN_ROWS; index++) begin : g_in
      if (level == 0) begin : g_first
        assign in_row[index] = first_row[index];
      end else begin : g_next
        assign in_row[index] = g_level[level-1].out_row[index];
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      row_t x;
      row_t y;
      row_t z;

      assign x = in_row[3*group];
      assign y = in_row[3*group+1];
      assign z = in_row[3*group+2];
      assign out_row[2*group] = x ^ y ^ z;
      assign out_row[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar rest = 3 * GROUPS; rest < IN_ROWS; rest++) begin : g_rest
      assign out_row[2*GROUPS+rest-3*GROUPS] = in_row[rest];
    end
  end

  assign sum_o   = g_level[LEVELS-1].out_row[0];
  assign carry_o = g_level[LEVELS-1].out_row[1];

endmodule
