FP32 arithmetic
~~~~~~~~~~~~~~~

Every FP32 value in the block is computed by one of three shared pipelines: an adder
(``dm_fp32_add``), a multiplier (``dm_fp32_mul``) and a reciprocal (``dm_fp32_recip``). A
subtraction a - b is an addition with the sign bit of b inverted by the user. Each pipeline
takes one operation per enabled clock and returns it a fixed number of enabled clocks later.
A model that follows the rules below matches the hardware bit for bit.

========== ===== ===== ============================================================
Port       Dir   Bits  Meaning
========== ===== ===== ============================================================
clk_i      in    1     Clock
rst_ni     in    1     Asynchronous reset, active low; clears the valid bits only
en_i       in    1     Advances every stage; when low, the whole pipeline holds
valid_i    in    1     An operation enters in this clock (sampled only with en_i)
a_i        in    32    First operand, IEEE-754 binary32
b_i        in    32    Second operand (adder and multiplier only)
valid_o    out   1     result_o holds a result
result_o   out   32    Result, IEEE-754 binary32
========== ===== ===== ============================================================

============== ========= ==================================================
Unit           Latency   Result
============== ========= ==================================================
dm_fp32_add    6         a + b
dm_fp32_mul    5         a * b
dm_fp32_recip  11        1 / a
============== ========= ==================================================

The latency counts clocks with en_i high, so an operation issued with valid_i in an enabled
clock appears on valid_o after exactly that many further enabled clocks. Results leave in
issue order, and valid_o and result_o stay unchanged while en_i is low.

Rounding and subnormals
^^^^^^^^^^^^^^^^^^^^^^^

Results are rounded to nearest, ties to even. Subnormals are not supported in either
direction:

* an input with a zero exponent field is read as zero of the same sign, whatever its
  mantissa;
* the result is first formed as IEEE-754 would form it with gradual underflow. If that result
  is subnormal it is replaced by zero of the same sign.

The second rule decides the one case where rounding matters at the bottom of the range. A
product whose exact value lies within half a subnormal step below 2^-126 rounds up to 2^-126
under gradual underflow, so the multiplier returns the smallest normal (0x00800000). For
example, (2 - 2^-23) * 2^-127 gives 0x00800000, while 1.5 * 2^-127 gives +0. A sum below
2^-126 is always exact and becomes zero. A C or C++ model can therefore compute in host
``float`` arithmetic with the default rounding mode and no flush mode, after replacing
subnormal inputs by signed zeros, and then replace a subnormal result by a signed zero.

A sum that cancels exactly gives +0, except that (-0) + (-0) gives -0. Overflow gives an
infinity of the result's sign.

Reciprocal
^^^^^^^^^^

The reciprocal is correctly rounded: it returns the binary32 value nearest to the exact 1/a,
which is never a tie. An input above 2^126 in magnitude has a subnormal reciprocal and gives
zero of the input's sign, so 1/2^127 = +0. A model should compute it from the integer
significand rather than as ``1.0f / a``, which is not guaranteed to be correctly rounded on
every host.

Special operands
^^^^^^^^^^^^^^^^

Every NaN result is the quiet NaN 0x7FC00000, whatever the sign and payload of the input
NaNs. No exception flags are kept.

======================================= ==================================
Operation                               Result
======================================= ==================================
any operation with a NaN operand        0x7FC00000
Inf + (-Inf)                            0x7FC00000
Inf + finite, Inf + Inf                 that infinity
0 * Inf (zero includes subnormals)      0x7FC00000
Inf * nonzero finite, Inf * Inf         infinity, sign is the XOR of signs
0 * finite                              zero, sign is the XOR of signs
1 / 0 (zero includes subnormals)        infinity of the input's sign
1 / Inf                                 zero of the input's sign
======================================= ==================================
