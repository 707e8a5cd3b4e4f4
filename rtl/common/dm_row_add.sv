// Sum of several rows without a chained ripple. Rows of three are cut to two by 3:2 carry-save
// rows until two are left, and with RESULTS = 1 those two go through a Sklansky prefix add. With
// RESULTS = 2 the two rows come out as they are, for a caller that registers them before its own
// carry-propagate add. Everything is modulo 2^WIDTH.

`include "dm_assert.svh"

module dm_row_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROWS = 2,
    parameter int unsigned RESULTS = 1
) (
    input  logic [   ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [RESULTS-1:0][WIDTH-1:0] sum_o
);

  `DM_STATIC_ASSERT(a_width, WIDTH >= 2)
  `DM_STATIC_ASSERT(a_rows, ROWS >= 2)
  `DM_STATIC_ASSERT(a_results, RESULTS == 1 || RESULTS == 2)

  function automatic int unsigned next_count(int unsigned count);
    return (count <= 2) ? count : (count / 3) * 2 + count % 3;
  endfunction

  function automatic int unsigned level_total(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count  = next_count(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_total(ROWS);

  // Carry-save rows
  logic [WIDTH-1:0] reduced_sum;
  logic [WIDTH-1:0] reduced_carry;

  if (ROWS > 2) begin : gen_tree
    always_comb begin
      logic [WIDTH-1:0] rows[ROWS];
      logic [WIDTH-1:0] next[ROWS];
      int unsigned count;
      int unsigned groups;

      for (int unsigned i = 0; i < ROWS; i++) begin
        rows[i] = rows_i[i];
      end
      count = ROWS;

      for (int unsigned level = 0; level < Levels; level++) begin
        groups = count / 3;
        for (int unsigned i = 0; i < ROWS; i++) begin
          next[i] = '0;
        end
        for (int unsigned g = 0; g < ROWS / 3; g++) begin
          if (g < groups) begin
            next[2*g] = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
            next[2*g+1] = ((rows[3*g] & rows[3*g+1]) | (rows[3*g] & rows[3*g+2])
                        | (rows[3*g+1] & rows[3*g+2])) << 1;
          end
        end
        for (int unsigned r = 0; r < 2; r++) begin
          if (r < count - 3 * groups) begin
            next[2*groups+r] = rows[3*groups+r];
          end
        end
        count = next_count(count);
        rows  = next;
      end

      reduced_sum   = rows[0];
      reduced_carry = rows[1];
    end
  end else begin : gen_two
    assign reduced_sum   = rows_i[0];
    assign reduced_carry = rows_i[1];
  end

  // Prefix add
  function automatic logic [WIDTH-1:0] prefix_add(logic [WIDTH-1:0] left, logic [WIDTH-1:0] right);
    logic [WIDTH-1:0] carry_generate;
    logic [WIDTH-1:0] carry_propagate;
    carry_generate  = left & right;
    carry_propagate = left ^ right;
    for (int unsigned span = 1; span < WIDTH; span = span * 2) begin
      for (int unsigned position = 0; position < WIDTH; position++) begin
        if ((position / span) % 2 == 1) begin
          carry_generate[position] = carry_generate[position] |
              (carry_propagate[position] & carry_generate[(position/span)*span-1]);
          carry_propagate[position] = carry_propagate[position]
              & carry_propagate[(position/span)*span-1];
        end
      end
    end
    return left ^ right ^ {carry_generate[WIDTH-2:0], 1'b0};
  endfunction

  if (RESULTS == 1) begin : gen_add
    assign sum_o = prefix_add(reduced_sum, reduced_carry);
  end else begin : gen_pair
    assign sum_o = {reduced_carry, reduced_sum};
  end

endmodule
