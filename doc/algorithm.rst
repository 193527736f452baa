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
  previous octave at even positions.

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
- 2 abs(D_k(x, y)) > T_c, where T_c is the ``CONTRAST`` register;
- D_k(x, y) is greater than each of its 26 neighbours D_{k+dk}(x + dx,
  y + dy) with dk, dx, dy in {-1, 0, 1}, not all 0, or less than each of
  them.

Note that the test is strict on integer samples, so two neighbours of equal
value are both refused. The double model's real-valued samples seldom tie,
and such an extremum is then a keypoint of the double model that this path
does not find.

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

Refiner
-------

The refiner fits a quadratic to the DoG around each candidate, moves the
centre at most once, and tests the fitted extremum. It reads nothing but the
candidate's snapshot. Below, D(dx, dy, dk) is box[2 + m_k + dk][2 + m_y +
dy][2 + m_x + dx] for the fit centre (m_x, m_y, m_k) relative to the
candidate, which is (0, 0, 0) for the first fit. Vector components are
ordered x, y, s, where s is the level axis. bitlen(v) is the number of bits
of an unsigned v without leading zeros, with bitlen(0) = 0.

Fit operands
~~~~~~~~~~~~

The gradient and the Hessian are kept as exact integers at four times
their value, so no central difference drops a bit::

    R_x  = 2 (D(1, 0, 0) - D(-1, 0, 0))
    K_xx = 4 (D(1, 0, 0) + D(-1, 0, 0) - 2 D(0, 0, 0))
    K_xy = D(1, 1, 0) - D(1, -1, 0) - D(-1, 1, 0) + D(-1, -1, 0)

R_y, R_s, K_yy, K_ss, K_xs and K_ys follow the same pattern along their
axes, and K is symmetric. With g and H the usual central-difference
gradient and Hessian, R = 4 g and K = 4 H, so the offset o that solves
K o = -R is the offset -H^-1 g of the textbook fit.

The operands are then block-normalized so that every multiply of the solve
takes 16-bit signed inputs. With m the largest magnitude among the nine
entries of K and the three of R::

    e  = max(0, bitlen(m) - 15)
    K' = K >> e
    R' = R >> e

Solve
~~~~~

The solve uses the adjugate A of K', which is symmetric::

    A_xx = K'_yy K'_ss - K'_ys K'_ys
    A_yy = K'_xx K'_ss - K'_xs K'_xs
    A_ss = K'_xx K'_yy - K'_xy K'_xy
    A_xy = K'_xs K'_ys - K'_xy K'_ss
    A_xs = K'_xy K'_ys - K'_xs K'_yy
    A_ys = K'_xy K'_xs - K'_xx K'_ys
    det  = K'_xx A_xx + K'_xy A_xy + K'_xs A_xs
    n_i  = -(A_ix R'_x + A_iy R'_y + A_is R'_s)

These are exact. The Hessian is near-singular when 2^20 abs(det) <= k^3,
where k is the largest abs(K'_ij). The test is evaluated as
abs(det) <= k^3 >> 20, which is the same because det is an integer, and it
holds for K' = 0 and for every det = 0. A near-singular fit rejects the
candidate.

Otherwise the offsets are formed with the reciprocal (y, p) = recip(abs(det))
of the section on the reciprocal unit. For each component::

    if |n_i| >= 2^(p + 2):  o_i = 2^21, with the sign of n_i det
    else:                   u_i = n_i 2^(20 - p), floored
                            v_i = u_i, negated when det < 0
                            o_i = clamp((v_i y) >> 24, -2^21, 2^21)

o_i is the offset in Q.20 sample units. Only its sign matters beyond
abs(o_i) > 1/2, so it is limited to 2 and the first line stands in for a
quotient that is certainly above 2.

Relocation
~~~~~~~~~~

A component moves the centre when abs(o_i) is above one half
(o_i > 2^19 or o_i < -2^19), by one sample toward the offset. Exactly one
half does not move. When the first fit moves the centre in any component:

- the keypoint is marked ``RELOCATED``;
- a new level outside 1 to 3 rejects the candidate as unstable;
- otherwise a second fit is made at the new centre from the same snapshot,
  whose 3 x 3 x 3 neighbourhood lies inside the box;
- a near-singular second fit rejects the candidate as singular, and a
  second fit that would move again rejects it as unstable.

The centre never moves twice. The final fit is the second fit of a
relocated candidate and the first fit otherwise, and its centre
(x_f, y_f, k_f) is the final integer position and level.

Response, contrast and edge tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The response D + g.o/2 is formed from the exact R of the final fit, not
from R', and rounded to the Q18.6 record format::

    S    = R_x o_x + R_y o_y + R_s o_s
    resp = 64 D(0, 0, 0) + ((S + 2^16) >> 17)

The candidate is rejected for contrast when abs(resp) < 64 T_c.

The edge test uses the spatial part of K' of the final fit. With E the
``EDGE_RATIO`` register (r = E / 16)::

    tr = K'_xx + K'_yy
    dt = K'_xx K'_yy - K'_xy K'_xy

The candidate is accepted when dt > 0 and 16 E tr^2 < (E + 16)^2 dt, and
rejected as an edge otherwise. The scale of K' cancels in the test.

A rejected candidate is counted once, under the first test it fails in this
order: singular first fit, level out of range, singular second fit, second
move, contrast, edge.

Widths
~~~~~~

.. list-table::
   :header-rows: 1

   * - value
     - width
   * - D
     - 17 bits signed
   * - R
     - 19 bits signed
   * - K diagonal, K off-diagonal
     - 21 and 19 bits signed
   * - K', R'
     - 16 bits signed (e is at most 5)
   * - A
     - 33 bits signed
   * - det, n_i
     - 49 bits signed
   * - u_i, v_i
     - 24 bits signed
   * - o_i
     - 23 bits signed, Q.20
   * - S
     - 42 bits signed
   * - resp
     - 24 bits signed, Q18.6
   * - tr, dt
     - 17 and 33 bits signed

The widest multiplies are 16 x 33 bits (det and n_i) and 24 x 25 bits
(v_i y). Their pipelining is free, because every product is exact.

Keypoint fields
~~~~~~~~~~~~~~~

An accepted keypoint of octave o gets these header fields::

    x     = ((((x_f << 20) + o_x) << o) + 2^7) >> 8      Q12.12
    y     = ((((y_f << 20) + o_y) << o) + 2^7) >> 8      Q12.12
    scale = ((k_f << 20) + o_s + 2^6) >> 7               Q3.13
    level = k_f
    response = resp

``MINIMUM`` is set when the detected D_k(x, y) is negative. Flag bit 0 is 0
in every record.

Keypoint selection
------------------

The tile cap and the budget follow the interface specification (Keypoint
selection). A keypoint belongs to the tile of its detected position (x, y),
not of its refined one, so its tile lies in its own stripe, and detection
order within a tile does not depend on the stripe width. With the budget N
on, keypoint i is kept when fewer than N keypoints of its tile beat it,
where j beats i when abs(resp_j) > abs(resp_i), or when the two are equal
and j was detected earlier. Kept keypoints go on to orientation in detection
order.

Reciprocal unit
---------------

One pipelined reciprocal serves the refiner and the orientation unit. For
an unsigned input a of up to 49 bits it returns (y, p) with
1/a ~ y 2^-(24 + p), where y is unsigned Q1.24 in [1/2, 1]::

    p = bitlen(a) - 1
    m = a 2^(23 - p), floored           Q1.23, 2^23 <= m < 2^24
    y = T_r[(m >> 17) & 63] << 8
    twice:
        P = (m y) >> 23
        y = (y (2^25 - P)) >> 24

The relative error of y 2^-(24 + p) is below 2^-22. For a = 0 the unit
returns y = 2^25 - 1 and p = 0. Neither user reads that output, because a
zero determinant is near-singular and a peak's denominator is positive.

Reciprocal square root
----------------------

The descriptor normalizes with a reciprocal square root. For an unsigned
input a of up to 40 bits it returns (y, q) with 1/sqrt(a) ~ y 2^-(24 + q)::

    q = (bitlen(a) - 1) >> 1
    m = a 2^(22 - 2 q), floored         Q2.22, 2^22 <= m < 2^24
    y = T_s[(m >> 18) - 16] << 8
    twice:
        t = (y y) >> 24
        u = (m t) >> 22
        y = (y (3 2^24 - u)) >> 25

The relative error is below 2^-21. For a = 0 the unit returns y = 0 and
q = 0.

Lattice sampling
----------------

Orientation and descriptor both sample the scale image G_{k_f} of the
keypoint's octave on a square lattice around the refined position. The
centre and the spacing are in Q.16 octave pixels::

    X = (x_f << 16) + (o_x >> 4)
    Y = (y_f << 16) + (o_y >> 4)
    j = (scale + 64) >> 7               round(64 s), 32 to 224
    d_ori  = T_ori[j]                   0.9 sigma
    d_desc = T_desc[j]                  0.75 sigma

A lattice point (P_x, P_y) in Q.16 is read by bilinear interpolation with 8
fractional bits of position. Reads are clamped to the octave::

    q_x = (P_x + 2^7) >> 8              Q.8, floored for negative positions
    i_x = q_x >> 8,   f_x = q_x & 255
    x_0 = clamp(i_x, 0, W_o - 1),   x_1 = clamp(i_x + 1, 0, W_o - 1)
    (y_0, y_1 and f_y likewise)
    t = (256 - f_x) G(x_0, y_0) + f_x G(x_1, y_0)
    b = (256 - f_x) G(x_0, y_1) + f_x G(x_1, y_1)
    L = ((256 - f_y) t + f_y b + 2^13) >> 14

L is an 18-bit unsigned sample in Q16.2. t and b are kept whole (24 bits
unsigned), with no rounding between the two directions.

A cell is the square between lattice points (i, j), (i + 1, j),
(i, j + 1) and (i + 1, j + 1), where i runs along the lattice's first axis
and j along its second. Its gradient in lattice axes is::

    du = L(i + 1, j) + L(i + 1, j + 1) - L(i, j) - L(i, j + 1)
    dv = L(i, j + 1) + L(i + 1, j + 1) - L(i, j) - L(i + 1, j)

du and dv are 20 bits signed. The scale factor of these differences is the
same for every cell and drops out of both histograms.

CORDIC
------

Angles are measured from the +x axis (increasing column) toward +y
(increasing row). Outside the CORDIC an angle is 16 bits unsigned in units
of 2 pi / 65536, the record's unit. Inside it is z, 21 bits signed in units
of 2 pi / 2^20. Both modes run 14 iterations, i = 0 to 13, with the table
a_i = round(atan(2^-i) 2^20 / (2 pi)). Every shift is arithmetic.

Vectoring takes (du, dv) to a magnitude M and an angle theta::

    if du < 0:  x = -8 du,  y = -8 dv,  z = 2^19
    else:       x =  8 du,  y =  8 dv,  z = 0
    for i = 0 to 13:
        if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + a_i
        else:       x, y, z = x - (y >> i), y + (x >> i), z - a_i
    M     = x >> 3
    theta = ((z + 8) >> 4) & 0xFFFF

x and y need 25 bits signed and M is 21 bits unsigned. The gain of about
1.6468 is left in M, because every magnitude of a histogram carries the same
gain and each histogram is used only relative to itself. A zero gradient
gives M = 0, so its angle carries no weight.

Rotation takes an angle theta to (cs, sn) ~ 2^16 (cos theta, sin theta)::

    flip = ((theta + 2^14) & 0xFFFF) >= 2^15
    t    = (theta + 2^15) & 0xFFFF when flip, theta otherwise
    z    = 16 t, with t read as 16 bits signed
    x    = 39797,  y = 0                 round(2^16 / 1.646760)
    for i = 0 to 13:
        if z >= 0:  x, y, z = x - (y >> i), y + (x >> i), z - a_i
        else:       x, y, z = x + (y >> i), y - (x >> i), z + a_i
    (cs, sn) = (-x, -y) when flip, (x, y) otherwise

cs and sn are 18 bits signed, Q1.16.

Orientation
-----------

The orientation lattice is 11 x 11 points, unrotated, with point (i, j) at
(X + (i - 5) d_ori, Y + (j - 5) d_ori) for i and j in 0 to 10. Its 100 cells
have centres (u, v) = (i - 4.5, j - 4.5) in lattice units. Cells with
u^2 + v^2 > 25 are masked, which leaves 80.

Each cell's gradient goes through CORDIC vectoring and votes into a
36-bin histogram. Bin k is centred on k 10 degrees, and a vote is divided
linearly between the two bins on either side of its angle::

    w = W_ori[|u| - 1/2][|v| - 1/2]     0 for a masked cell
    V = (M w) >> 16
    T = 36 theta                        b = T >> 16,  f = T & 0xFFFF
    h[b]            += V - ((V f) >> 16)
    h[(b + 1) % 36] += (V f) >> 16

Bins are 27 bits unsigned. The histogram is smoothed once around the
circle, kept at four times the [1 2 1]/4 result so that no bit and no
comparison changes::

    hs[k] = h[k - 1] + 2 h[k] + h[k + 1]      indices modulo 36, 29 bits

Bin k is a peak when all of these hold, with H the largest hs:

- hs[k] > hs[k - 1];
- hs[k] >= hs[k + 1];
- 5 hs[k] >= 4 H.

Such a bin exists unless every hs is equal, as in a flat window. A keypoint
without a peak produces no record and is counted in ``CNT_DROP_NO_PEAK``.
Each peak refines its angle with a parabola through hs[k - 1], hs[k] and
hs[k + 1], using the reciprocal unit::

    num   = hs[k + 1] - hs[k - 1]
    den   = 2 hs[k] - hs[k - 1] - hs[k + 1]          den > 0, |num| <= den
    (y, p) = recip(den)
    a     = num 2^(20 - p), floored                  22 bits signed
    delta = (a y) >> 25                              Q.20, -1/2 to 1/2
    P     = (k << 20) + delta
    angle = ((P 58254 + 2^24) >> 25) & 0xFFFF        58254 = round(2^21 / 36)

A plateau of two equal bins gives delta of one half within the
reciprocal's error, which is the midpoint between them. Peaks are emitted
in ascending bin order, and each becomes one record whose ``peak`` field
counts from 0.

Descriptor
----------

The descriptor lattice is 17 x 17 points, rotated by the record's angle.
With (cs, sn) from CORDIC rotation of that angle, the lattice axes are::

    e_u = ((cs d_desc) >> 16, (sn d_desc) >> 16)
    e_v = (-e_u.y, e_u.x)

and point (i, j), for i and j in 0 to 16, lies at
(X, Y) + (i - 8) e_u + (j - 8) e_v. The 256 cells have centres
(u, v) = (i - 7.5, j - 7.5). Because du and dv are taken along the lattice
axes, the CORDIC angle phi of a cell is already relative to the keypoint.

Each cell votes into 4 x 4 spatial bins and 8 angle bins, linearly in all
three. Its spatial position is (2i - 3) / 8 columns and (2j - 3) / 8 rows
from the centre of bin 0, so the spatial weights are exact eighths::

    V   = (M W_desc[|u| - 1/2][|v| - 1/2]) >> 16
    c_0 = (2i - 3) >> 3,  f_c = (2i - 3) & 7   (8 - f_c to c_0, f_c to c_0 + 1)
    r_0 = (2j - 3) >> 3,  f_r = (2j - 3) & 7   (8 - f_r to r_0, f_r to r_0 + 1)
    b_0 = phi >> 13,      f_a = phi & 0x1FFF

For every row r and column c in 0 to 3 that the cell reaches, with w_r and
w_c their weights in eighths::

    Q = V w_r w_c
    U = (Q f_a) >> 13
    h[(4 r + c) 8 + b_0]           += Q - U
    h[(4 r + c) 8 + (b_0 + 1) % 8] += U

Rows and columns outside 0 to 3 receive nothing. The 128 accumulators are
35 bits unsigned. The vector is then normalized, clamped at 0.2 and
normalized again::

    e   = max(0, bitlen(max h) - 16)
    v_n = h_n >> e                                   16 bits
    (y_1, q_1) = rsqrt(sum v_n^2)                    sum of 39 bits
    a_n = min((v_n y_1) >> (8 + q_1), 13107)         Q0.16, 13107 is 0.2
    (y_2, q_2) = rsqrt(sum a_n^2)                    sum of 35 bits
    byte_n = min(255, (a_n y_2 + 2^(14 + q_2)) >> (15 + q_2))

byte_n is min(255, round(512 a_n / sqrt(sum a_n^2))). A descriptor of an
all-zero histogram is all zero. Element n is (4 row + column) 8 + bin, with
rows along e_v and columns along e_u.

Keypoint records
----------------

Every peak of a kept keypoint becomes one record. Its header carries the
keypoint fields of the refiner, the peak's angle and index, and the flags
``MINIMUM``, ``RELOCATED`` and, in the build without the descriptor,
``NO_DESC``. Records of one keypoint follow each other in peak order.

The records of a pass reach the ring ordered by the detected row y, then the
detected column x, then the detected level k of their candidate, then the
peak index. This is the candidate order with the stripes merged, so it does
not depend on the stripe width. A pass whose record count exceeds the
staging capacity min(``STAGE_SIZE``, 16384) writes no record at all.

Constant tables
---------------

All tables are generated, with the rounding round(v) = floor(v + 1/2), by
the table generator of the C model (``dv/model/c/gen_tables.py``). It
writes the model's C header and, on request, a SystemVerilog package of the
same constants for the RTL.

.. list-table::
   :header-rows: 1

   * - table
     - entries
     - value
   * - T_r
     - 64 of 16 bits
     - round(2^16 / (1 + (i + 1/2) / 64))
   * - T_s
     - 48 of 16 bits, i = 0 to 47
     - round(2^16 / sqrt((i + 16.5) / 16))
   * - a_i
     - 14 of 18 bits
     - round(atan(2^-i) 2^20 / (2 pi))
   * - W_ori
     - 5 x 5 of 16 bits
     - round(2^16 exp(-0.18 (u^2 + v^2))), 0 where u^2 + v^2 > 25
   * - W_desc
     - 8 x 8 of 16 bits
     - round(2^16 exp(-(u^2 + v^2) / 128))
   * - T_ori
     - 256 of 18 bits
     - round(1.44 2^(j / 192) 2^16)
   * - T_desc
     - 256 of 18 bits
     - round(1.2 2^(j / 192) 2^16)

W_ori and W_desc are symmetric and indexed by abs(u) - 1/2 and
abs(v) - 1/2. T_ori and T_desc hold 0.9 sigma and 0.75 sigma for
sigma = 1.6 2^(s / 3) at s = j / 64, and only j = 32 to 224 is reached.
