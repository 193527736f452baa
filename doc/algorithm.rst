Algorithm specification
=======================

This document fixes every arithmetic step of the engine, exactly enough that
a C model written from it alone produces the same records as the RTL, bit
for bit. The double-precision model follows the same steps with real
arithmetic in place of each rounding, table and iteration, and is the
accuracy reference.

Notation: ``>>`` is an arithmetic shift right (floor division by a power of
two), ``clamp(v, lo, hi)`` limits v to [lo, hi], and ``round(v)`` is
floor(v + 1/2). All integer widths are stated where they matter. Octave o
has width W_o = W >> o and height H_o = H >> o.

Octave base
-----------

The base B_o of octave o is an image of 16-bit unsigned samples.

- Octave 0, 8-bit input: B_0(x, y) = p(x, y) << 8.
- Octave 0, 10-bit input: B_0(x, y) = (p(x, y) & 0x3FF) << 6.
- Octave o > 0: B_o(x, y) = G_{o-1,3}(2x, 2y), the scale-3 image of the
  previous octave (twice the blur of its scale 0) at even positions.

Outside the octave the base is extended by edge replication:
B_o(x, y) = B_o(clamp(x, 0, W_o - 1), clamp(y, 0, H_o - 1)).

Scale images
------------

Six scales s = 0 to 5 are each filtered directly from the base. Kernel s of
bank b is 16 unsigned coefficients c_0 to c_15 (c_0 of 17 bits, the others
of 16), with c_0 + 2 (c_1 + ... + c_15) = 65,536. Octave 0 uses bank 0 and
octaves 1 to 3 use bank 1.

The vertical pass runs first and is rounded to 16 bits::

    V_s(x, y) = (c_0 B(x, y) + sum_{k=1..15} c_k (B(x, y - k) + B(x, y + k))
                 + 2^15) >> 16

The horizontal pass runs on V_s and is rounded the same way::

    G_s(x, y) = (c_0 V_s(x, y) + sum_{k=1..15} c_k (V_s(x - k, y) + V_s(x + k, y))
                 + 2^15) >> 16

Both sums are below 2^32 and both results fit 16 bits because the
coefficients are unsigned and sum to 65,536. Each rounding adds at most half
an LSB, so G_s is within one LSB of the double-precision convolution of the
extended base with the same coefficients.

V_s depends on the column only through the base, so V_s(x, y) equals
V_s(clamp(x, 0, W_o - 1), y). G_s at a column outside the octave is defined
by the formula but is never used by any later step, because the detector
stays 5 pixels inside the frame and every lattice sample reads the scale
image at a position clamped to the frame.

Difference of Gaussians
-----------------------

Five DoG levels k = 0 to 4 are D_k(x, y) = G_{k+1}(x, y) - G_k(x, y), 17-bit
signed, in DoG LSBs of the 16-bit scale.

Candidates
----------

A sample D_k(x, y) is a candidate when all of the following hold:

- k is 1, 2 or 3;
- 5 <= x <= W_o - 6 and 5 <= y <= H_o - 6;
- 2 |D_k(x, y)| > T_c, where T_c is the ``CONTRAST`` register;
- D_k(x, y) is greater than each of its 26 neighbours D_{k+dk}(x + dx,
  y + dy) with dk, dx, dy in {-1, 0, 1}, not all 0, or less than each of
  them.

The candidates of a pass are ordered by stripe (left to right), then y, then
x, then k. A candidate belongs to the stripe whose interior holds its
column.

Each candidate carries a snapshot of the 5 x 5 x 5 DoG box around it::

    box[l][r][c] = D_{k-2+l}(x - 2 + c, y - 2 + r)   for 0 <= k - 2 + l <= 4
                 = 0                                  otherwise

with l, r, c in 0 to 4, so the candidate is box[2][2][2]. Every position of
the box lies inside the octave because of the border rule. The snapshot
holds everything the refiner reads, including the second fit after a
relocation.
