// Exact signed sum of products plus an addend, for the wide integer geometry of the homogeneous
// path. Operands are cut into 14-bit limbs, and every limb product is reduced to a sum and a carry
// vector that are registered without a carry-propagate add. One stage of carry-save adders then
// reduces all those vectors to two, and the carry-propagate add runs over the following stages,
// 32 bits per stage. The latency is 2 + ceil(OUT_W / 32).
//
// A subtracted product enters as the ones' complement of its vectors, and the missing ones and
// the offsets of the limb products are added back as one constant term. The result is exact
// whenever it fits OUT_W bits. EARLY_A and EARLY_B take an operand one clock early from a delay
// line and register the limbs here.

`include "dm_assert.svh"

module dm_setup_sop #(
    parameter int unsigned N = 2,
    parameter int unsigned A_W = 42,
    parameter int unsigned B_W = 42,
    parameter int unsigned OUT_W = 84,
    parameter logic [N-1:0] NEGATE = '0,
    parameter bit EARLY_A = 1'b0,
    parameter bit EARLY_B = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic [    N-1:0][A_W-1:0] a_i,
    input logic [    N-1:0][B_W-1:0] b_i,
    input logic [OUT_W-1:0]          addend_i,

    output logic [OUT_W-1:0] sum_o
);

  // A 15 x 15 limb product fits one clock where a 17 x 17 one does not, and 14 bits divide the
  // 42- and 84-bit operands exactly
  localparam int unsigned LimbW = 14;
  localparam int unsigned LimbsA = (A_W + LimbW - 1) / LimbW;
  localparam int unsigned LimbsB = (B_W + LimbW - 1) / LimbW;
  localparam int unsigned FactorW = LimbW + 1;
  localparam int unsigned PartialW = 2 * FactorW;
  localparam int unsigned Partials = N * LimbsA * LimbsB;
  localparam int unsigned Terms = 2 * Partials + 2;
  localparam int unsigned Chunks = (OUT_W + 31) / 32;
  localparam int unsigned ChunkW = 32;
  localparam int unsigned WideW = Chunks * ChunkW;

  // Limb of an operand: lower limbs unsigned, top limb signed
  function automatic logic signed [LimbW:0] limb_a(logic [A_W-1:0] value, int unsigned index);
    logic [LimbsA*LimbW-1:0] wide;
    wide = {{(LimbsA * LimbW - A_W) {value[A_W-1]}}, value};
    if (index == LimbsA - 1) begin
      return $signed({wide[LimbsA*LimbW-1], wide[index*LimbW+:LimbW]});
    end
    return $signed({1'b0, wide[index*LimbW+:LimbW]});
  endfunction

  function automatic logic signed [LimbW:0] limb_b(logic [B_W-1:0] value, int unsigned index);
    logic [LimbsB*LimbW-1:0] wide;
    wide = {{(LimbsB * LimbW - B_W) {value[B_W-1]}}, value};
    if (index == LimbsB - 1) begin
      return $signed({wide[LimbsB*LimbW-1], wide[index*LimbW+:LimbW]});
    end
    return $signed({1'b0, wide[index*LimbW+:LimbW]});
  endfunction

  // Limbs of each partial product
  logic signed [LimbW:0] limb_left [Partials];
  logic signed [LimbW:0] limb_right[Partials];

  for (genvar p = 0; p < N; p++) begin : gen_limbs
    for (genvar u = 0; u < LimbsA; u++) begin : gen_a
      for (genvar v = 0; v < LimbsB; v++) begin : gen_b
        if (EARLY_A) begin : gen_left_copy
          always_ff @(posedge clk_i) begin
            if (en_i) begin
              limb_left[(p*LimbsA+u)*LimbsB+v] <= limb_a(a_i[p], u);
            end
          end
        end else begin : gen_left
          assign limb_left[(p*LimbsA+u)*LimbsB+v] = limb_a(a_i[p], u);
        end
        if (EARLY_B) begin : gen_right_copy
          always_ff @(posedge clk_i) begin
            if (en_i) begin
              limb_right[(p*LimbsA+u)*LimbsB+v] <= limb_b(b_i[p], v);
            end
          end
        end else begin : gen_right
          assign limb_right[(p*LimbsA+u)*LimbsB+v] = limb_b(b_i[p], v);
        end
      end
    end
  end

  // Signed limb product as a sum and a carry vector. The Baugh-Wooley rows are all non-negative,
  // so the two vectors add up exactly to the product plus ProductOffset and no carry is lost off
  // the top. This keeps the carry-propagate add of every multiplier out of the product stage,
  // which otherwise missed the clock where the limb registers fan out widely.
  localparam logic [PartialW-1:0] ProductOffset = PartialW'((1 << (PartialW - 1)) - (1 << FactorW));

  function automatic logic [FactorW-1:0][PartialW-1:0] limb_rows(logic [FactorW-1:0] left,
                                                                 logic [FactorW-1:0] right);
    logic [FactorW-1:0][PartialW-1:0] rows;
    logic [FactorW-1:0] bits;

    for (int unsigned i = 0; i < FactorW; i++) begin
      for (int unsigned j = 0; j < FactorW; j++) begin
        bits[j] = left[i] & right[j];
      end
      if (i == FactorW - 1) begin
        bits[FactorW-2:0] = ~bits[FactorW-2:0];
      end else begin
        bits[FactorW-1] = ~bits[FactorW-1];
      end
      rows[i] = PartialW'(bits) << i;
    end
    return rows;
  endfunction

  // Partial products
  logic [1:0][PartialW-1:0] limb_product[Partials];
  logic [1:0][PartialW-1:0] partial_q[Partials];
  logic [OUT_W-1:0] addend_q;

  for (genvar i = 0; i < Partials; i++) begin : gen_limb_product
    dm_row_add #(
        .WIDTH  (PartialW),
        .ROWS   (FactorW),
        .RESULTS(2)
    ) u_rows (
        .rows_i(limb_rows(limb_left[i], limb_right[i])),
        .sum_o (limb_product[i])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      partial_q <= limb_product;
      addend_q  <= addend_i;
    end
  end

  function automatic logic [OUT_W-1:0] place(logic [PartialW-1:0] vector, int unsigned shift,
                                             logic negate);
    logic [OUT_W-1:0] term;
    term = OUT_W'(vector) << shift;
    return negate ? ~term : term;
  endfunction

  // Offsets of the limb products, and one for each complemented vector
  function automatic logic [OUT_W-1:0] correction();
    logic [OUT_W-1:0] total;
    logic [OUT_W-1:0] offset;
    total = '0;
    for (int unsigned p = 0; p < N; p++) begin
      for (int unsigned u = 0; u < LimbsA; u++) begin
        for (int unsigned v = 0; v < LimbsB; v++) begin
          offset = OUT_W'(ProductOffset) << ((u + v) * LimbW);
          total  = NEGATE[p] ? total + offset + OUT_W'(2) : total - offset;
        end
      end
    end
    return total;
  endfunction

  // Carry-save reduction in one stage
  logic [Terms-1:0][OUT_W-1:0] terms;
  logic [1:0][OUT_W-1:0] reduced;

  always_comb begin
    for (int unsigned p = 0; p < N; p++) begin
      for (int unsigned u = 0; u < LimbsA; u++) begin
        for (int unsigned v = 0; v < LimbsB; v++) begin
          for (int unsigned k = 0; k < 2; k++) begin
            terms[2*((p*LimbsA+u)*LimbsB+v)+k] =
                place(partial_q[(p*LimbsA+u)*LimbsB+v][k], (u + v) * LimbW, NEGATE[p]);
          end
        end
      end
    end
    terms[2*Partials] = addend_q;
    terms[2*Partials+1] = correction();
  end

  dm_row_add #(
      .WIDTH  (OUT_W),
      .ROWS   (Terms),
      .RESULTS(2)
  ) u_reduce (
      .rows_i(terms),
      .sum_o (reduced)
  );

  // Carry-propagate add, one 32-bit piece per stage
  function automatic logic [ChunkW:0] add_piece(logic [WideW-1:0] left, logic [WideW-1:0] right,
                                                logic carry, int unsigned index);
    return {1'b0, left[index*ChunkW+:ChunkW]} + {1'b0, right[index*ChunkW+:ChunkW]}
         + (ChunkW + 1)'(carry);
  endfunction

  logic [WideW-1:0] left_q[Chunks+1];
  logic [WideW-1:0] right_q[Chunks+1];
  logic [WideW-1:0] result_q[Chunks+1];
  logic carry_q[Chunks+1];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      left_q[0]   <= WideW'(reduced[0]);
      right_q[0]  <= WideW'(reduced[1]);
      result_q[0] <= '0;
      carry_q[0]  <= 1'b0;
      for (int unsigned q = 0; q < Chunks; q++) begin
        logic [ ChunkW:0] piece;
        logic [WideW-1:0] result;
        piece = add_piece(left_q[q], right_q[q], carry_q[q], q);
        result = result_q[q];
        result[q*ChunkW+:ChunkW] = piece[ChunkW-1:0];
        left_q[q+1]   <= left_q[q];
        right_q[q+1]  <= right_q[q];
        result_q[q+1] <= result;
        carry_q[q+1]  <= piece[ChunkW];
      end
    end
  end

  assign sum_o = result_q[Chunks][OUT_W-1:0];

  // Only the sum's own bits are read at the end
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_bits = ^{carry_q[Chunks], left_q[Chunks], right_q[Chunks], result_q[Chunks]};

  `DM_ASSERT_KNOWN(a_en_known, en_i)

endmodule
