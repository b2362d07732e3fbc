===================================
Goderich-DBF fixed-point datapath
===================================

The datapath works on two's complement integers, and I and Q are processed
separately unless a complex product is named. Every width, scaling, rounding
and saturation point of it is fixed below, completely enough to write a
bit-exact model from.

1. Common operators
===================

1.1 Convergent rounding
-----------------------

``rnd(a, s)`` divides the integer ``a`` by ``2^s`` and rounds to the nearest
integer, with ties to the even neighbour. For ``s = 0`` it returns ``a``. For
``s >= 1``, with ``q = floor(a / 2^s)`` and ``r = a - q * 2^s``, the result is
``q + 1`` if ``r > 2^(s-1)``, ``q`` if ``r < 2^(s-1)``, and ``q + (q mod 2)`` if
``r = 2^(s-1)``. In hardware this is ``(a + 2^(s-1) - 1 + a[s]) >>> s``.

1.2 Symmetric saturation
------------------------

``sat(a, W)`` clamps ``a`` to the range ``-(2^(W-1) - 1)`` to ``2^(W-1) - 1``.
The most negative code ``-2^(W-1)`` is never produced, so a later negation can
never overflow. Every clamped I or Q value adds one to the counter of its
unit. A complex value whose I and Q both clamp adds two.

``S(a, s, W)`` is ``sat(rnd(a, s), W)``.

1.3 Complex products
--------------------

For ``a = (ai, aq)`` and ``b = (bi, bq)`` the complex product is
``(ai * bi - aq * bq, ai * bq + aq * bi)``, formed exactly before any rounding.
Multiplication by ``-j`` maps ``(ai, aq)`` to ``(aq, -ai)`` and is exact.

1.4 Twiddle factors
-------------------

A twiddle factor has 18-bit I and Q with 16 fraction bits, so 1.0 is 65,536.
``R(v)`` rounds a real number to the nearest integer, halves away from zero.
The twiddle tables of the two transforms are given below.

.. list-table:: Twiddle tables
   :header-rows: 1

   * - Transform
     - Exponent range
     - Factor ``W(e)``
   * - Analysis FFT, 256 points
     - 0 to 255
     - ``(R(65536 cos(2 pi e / 256)), R(-65536 sin(2 pi e / 256)))``
   * - Inverse FFT, 2,048 points
     - 0 to 1,023
     - ``(R(65536 cos(2 pi e / 2048)), R(65536 sin(2 pi e / 2048)))``

A twiddle product ``T(a, W)`` is the exact complex product followed by
``S(., 16, 18)`` on I and Q. A factor of 1.0 reproduces its input exactly.

2. Time indexing
================

The datapath starts a clean acquisition at the first frame strobe after the
enable is applied. Sample ``n = 0`` of every element is the sample that carries
that strobe, and step ``m = 0`` covers samples 0 to 127. Each step is tagged
with its frame number and its step number within the frame (0 to 255). The
parity term ``m`` in sections 4.3 and 7.2 is the step number within the frame,
which has the same parity as the absolute step index because a frame holds an
even number of steps.

Every history (ingress delay line, analysis history, synthesis history) reads
as zero for any sample or transform from before the acquisition started.

3. Ingress
==========

3.1 Input
---------

A lane carries I in TDATA[13:0] and Q in TDATA[29:16]. Bits [15:14] and
[31:30] are ignored. A lane whose bit in LANE_ENABLE is clear supplies
``x = 0`` to the datapath.

A sample of an enabled lane whose I or Q equals -8,192 or 8,191 adds one to the
element's clip counter. This is counted on the input sample, before delay and
gain, and only for the samples of a running acquisition, from its sample 0.

3.2 Delay
---------

With the delay ``d`` of element ``e`` (0 to 64 samples), the delayed sample is
``xd[n] = x[n - d]``, and ``x`` is zero before sample 0.

3.3 Gain
--------

The gain ``g = (gi, gq)`` is a signed 16-bit complex value with 14 fraction
bits, so 1.0 is 16,384 (0x4000). The ingress output is

``y[n] = S(xd[n] * g, 12, 16)``

on I and Q, with the complex product of section 1.3. A gain of 1.0 therefore
scales the 14-bit input by four into the 16-bit range. Saturations add to the
ingress gain saturation counter.

Delay and gain come from the active calibration set (interface section 2.5),
which changes only at a frame start, from its sample 0.

4. Analysis bank
================

4.1 Polyphase filter
--------------------

The user prototype ``h[0..3071]`` holds signed 18-bit coefficients, loaded by
``pfb load side=user`` in natural order. For element ``e``, step ``m`` and
branch ``r`` (0 to 255), let ``p(r) = (127 - r) mod 256`` and

``j(r) = 128 m + r`` for ``r < 128``, and ``j(r) = 128 m + r - 256`` otherwise.

The branch output is

``u[r] = S( sum over t = 0..11 of h[256 t + p(r)] * y[j(r) - 256 t], 17, 18)``

on I and Q, where ``y`` is the ingress output of element ``e`` and is zero
before sample 0. Each product is 16 x 18 bits and the sum is exact (38 bits).
Saturations add to the analysis filter counter.

Branch ``r`` below 128 reads blocks ``m, m-2, ..., m-22`` and branch ``r`` from
128 reads blocks ``m-1, m-3, ..., m-23``, at offset ``r mod 128`` in the block.

4.2 Analysis FFT
----------------

The FFT takes ``a[r] = u[r]`` for ``r = 0..255`` in natural order and runs
eight stages ``s = 0..7`` as four radix-2^2 pairs ``P = 0..3``. Bit ``s`` of
FFT_A_SCALE is the shift ``sh(s)`` (0 or 1) of stage ``s``. Pair ``P`` works
on blocks of ``N = 256 / 4^P`` consecutive entries with ``Q = N / 4``. In every
block starting at ``b``:

Stage ``2P`` (first butterfly), for ``n = 0 .. N/2 - 1``::

    x0 = a[b + n]
    x1 = a[b + n + N/2]
    a[b + n]       = S(x0 + x1, sh(2P), 18)
    a[b + n + N/2] = S(x0 - x1, sh(2P), 18)

Stage ``2P + 1`` (second butterfly), for ``n1 = 0, 1`` and ``n3 = 0 .. Q-1``::

    i0 = b + n1 * N/2 + n3
    i1 = i0 + Q
    y0 = a[i0]
    y1 = a[i1], multiplied by -j when n1 = 1
    a[i0] = S(y0 + y1, sh(2P+1), 18)
    a[i1] = S(y0 - y1, sh(2P+1), 18)

Twiddle, after stage ``2P + 1``, for ``n1, n2 = 0, 1`` and ``n3 = 0 .. Q-1``::

    i = b + n1 * N/2 + n2 * Q + n3
    a[i] = T(a[i], W(n3 * (n1 + 2 * n2) * 4^P))

with the analysis twiddles of section 1.4. In pair 3 every exponent is zero
and the step leaves the data unchanged.

After stage 7, ``a[i]`` holds bin ``k = bitrev8(i)``. Saturations of every
stage and twiddle add to the analysis FFT counter.

4.3 Circular-shift correction
-----------------------------

The sub-channel sample of element ``e``, sub-channel ``k``, step ``m`` is

``X[k] = a[bitrev8(k)]``, negated on I and Q when ``k * m`` is odd.

Because of symmetric saturation the negation is exact. Sub-channel ``k`` is
centred at ``k * 125 kHz`` for ``k < 128`` and at ``(k - 256) * 125 kHz``
otherwise, relative to the element's band centre.

4.4 Fine delay
--------------

The fine delay ``d`` of element ``e`` (signed, -256 to 255) comes from the
calibration set that the step's tag names. For sub-channel ``k`` the signed
index is ``c = k`` for ``k < K / 2`` and ``c = k - K`` otherwise, with
``K = 256`` (64 in the reduced configuration). The phase index is

``p = (-c * d * 65536 / (256 K)) mod 65536``

which is an integer for both configurations (a factor of 1 at ``K = 256`` and
4 at ``K = 64``). With ``p = 16384 q + 256 h + l`` (``q`` 0 to 3, ``h`` 0 to
63, ``l`` 0 to 255) and ``R`` of section 1.4, the two table factors are

``A(h) = (R(65536 cos(2 pi h / 256)), R(65536 sin(2 pi h / 256)))``

``B(l) = (R(65536 cos(2 pi l / 65536)), R(65536 sin(2 pi l / 65536)))``

Their exact complex product is rounded to ``u = (rnd(., 16), rnd(., 16))`` on
I and Q, without saturation (every value lies within plus or minus 65,537).
The factor ``v`` is ``u`` turned by ``q`` quarter turns: ``(ui, uq)`` for
``q = 0``, ``(-uq, ui)`` for 1, ``(-ui, -uq)`` for 2 and ``(uq, -ui)`` for 3.
The output is

``Z[k] = S(X[k] * v, 16, 18)``

on I and Q, with the exact complex product of section 1.3. Saturations add to
the fine delay counter. For ``d = 0``, ``p = 0`` and ``v = (65536, 0)``, so
``Z = X`` exactly.

4.5 Corner turn
---------------

The corner turn stores ``Z`` unchanged, 18-bit I and Q.

5. Beamformer
=============

Beat ``i`` (0 to 1,151) of a step holds slot ``2i`` (pipe 0) and slot
``2i + 1`` (pipe 1). Both use the bank ``B`` chosen for the step.

5.1 Map word
------------

The map word of slot ``s`` in bank ``B`` is decoded with the (43,36) code of
section 9. A double-bit error makes the slot inactive for the step and adds to
the map uncorrectable counter. A corrected error adds to the map corrected
counter. An inactive slot, or one whose valid bit is clear, gives ``0`` and
decodes no weights.

5.2 Beamlet sum
---------------

For an active slot with user sub-channel ``k`` and weights ``w[e]`` (signed
16-bit I and Q, 15 fraction bits), each decoded with the (39,32) code:

``z = S( sum over e = 0..15 of Z_e[k] * w[e], 15, 24)``

with exact complex products (18 x 16 bits) and an exact sum. A weight with a
double-bit error contributes zero and adds to the weight uncorrectable counter.
A corrected weight adds to the weight corrected counter. Saturations add to the
beamformer counter.

6. Cascade
==========

The cascade output of a tile is

``c = sat(local + upstream, 24)``

on I and Q, where ``upstream`` is zero on the head and for any beat sent
without its upstream partner (the degraded cases of the cascade rules).
Saturations add to the cascade counter.

7. Channel switch
=================

Only the tail runs the switch, and only traffic slots 0 to 2,047 reach it.

7.1 Gain
--------

A beamlet with feeder bin ``b`` and gain ``G`` (signed 16-bit, 15 fraction
bits) gives ``v = S(c * G, 18, 18)`` on I and Q, a real gain.

7.2 Parity sign
---------------

``V[b] = v``, negated on I and Q when ``b * m`` is odd. The negation is exact.

7.3 Bins
--------

A feeder bin that no traffic slot of the step's bank owns (bin table entry
invalid) is zero. A bin whose owner slot wrote nothing in the step, for
example because its map word had a double-bit error, is also zero for that
step, as the switch rule of the interface document gives.

8. Synthesis bank
=================

8.1 Inverse FFT
---------------

The inverse FFT takes the 2,048 bins in bit-reversed order,
``A[i] = V[bitrev11(i)]``, and runs eleven radix-2 decimation-in-time stages
``s = 0..10``. Bit ``s`` of FFT_S_SCALE is the shift ``sh(s)`` of stage ``s``.
With ``D = 2^s``, for every block of ``2D`` entries starting at ``b`` and
``j = 0 .. D-1``::

    t = T(A[b + j + D], W(j * 1024 / D))
    x = A[b + j]
    A[b + j]     = S(x + t, sh(s), 18)
    A[b + j + D] = S(x - t, sh(s), 18)

with the inverse twiddles of section 1.4. After stage 10, ``z[n] = A[n]`` in
natural order. Feeder bin ``b`` is centred at ``b * 125 kHz`` for ``b < 1024``
and at ``(b - 2048) * 125 kHz`` otherwise, relative to the feeder band
centre. Saturations of every stage and twiddle add to the inverse FFT counter.

8.2 Synthesis commutator
------------------------

The feeder prototype ``g[0..24575]`` holds signed 18-bit coefficients, loaded
by ``pfb load side=feeder`` in natural order. With ``z_m`` the inverse FFT
output of step ``m``, feeder sample ``n`` (0 to 1,023) of step ``m`` is

``f[1024 m + n] = S( sum over j = 0..23 of g[n + 1024 j] * z_(m-j)[n + 1024 (j mod 2)], 18, 16)``

on I and Q, with exact 18 x 18-bit products and an exact sum. ``z_(m-j)`` is
zero for a transform from before the acquisition started. Saturations add to
the synthesis counter. The feeder output carries I in TDATA[15:0] and Q in
TDATA[31:16].

9. SECDED codes
===============

Both codes are Hsiao codes with seven check bits. The columns of the parity
check matrix for data bits are taken in order from the list of 7-bit values of
weight three in ascending numeric order (7, 11, 13, 14, 19, ...), followed by
the values of weight five in ascending order. Data bit ``d`` uses column ``d``
of that list. Check bit ``c`` (0 to 6) is the XOR of every data bit whose
column has bit ``c`` set. The code words are laid out as follows.

.. list-table:: Code words
   :header-rows: 1

   * - Word
     - Data
     - Code word layout
   * - Weight, (39,32)
     - ``{Q[15:0], I[15:0]}``
     - data in bits [31:0], check bits in [38:32]
   * - Map, (43,36)
     - ``{valid, user_sub[7:0], bin[10:0], gain[15:0]}``
     - data in bits [35:0], check bits in [42:36]
   * - Slot shadow, (39,32)
     - ``{20'b0, valid, bin[10:0]}``
     - data in bits [31:0], check bits in [38:32]

The syndrome is the stored check bits XOR the check bits recomputed from the
stored data. A zero syndrome is clean. A syndrome equal to a data column flips
that data bit, and a syndrome of weight one is a check-bit error, both
corrected. Any other syndrome is uncorrectable.

10. Counters
============

Every counter is 32 bits and stops at 2^32 - 1. An event source may add more
than one in a cycle, and the counter adds the full amount.

11. Monitor sums
================

A mon window adds one sample per step to five sums, with the products and sums
of interface section 3.4. Every product and sum is exact. Nothing is rounded or
saturated, so the widths below are chosen to make an overflow impossible.

11.1 Bound per sample
---------------------

Each part of ``S``, ``D_EW`` and ``D_NS`` is a 24-bit two's complement value of
magnitude at most 2^23. The cascade never produces -2^23, but the bound is
taken over every 24-bit code. A real product is then at most 2^46 in
magnitude, and each sum adds two products per sample, so one sample changes a
sum by at most 2^47. A power sample lies between 0 and 2^47.

11.2 Samples per window
-----------------------

A window holds at most ``256 N`` steps and adds at most one sample per step.
The unit also closes a window when its sample count reaches ``256 N``, which
matters only when a frame preset moves the frame numbers back inside the
window. At ``N = 65,535`` a window holds at most 16,776,960 samples, which is
less than 2^24.

11.3 Widths
-----------

The bounds of a full window at ``N = 65,535`` and the widths they need are
listed below.

.. list-table:: Monitor sum widths
   :header-rows: 1

   * - Value
     - Bound
     - Width
   * - power
     - 0 to 2^47 x 16,776,960 = 2^71 - 2^55
     - 71 bits unsigned
   * - ew_re, ew_im, ns_re, ns_im
     - magnitude at most 2^71 - 2^55
     - 72 bits two's complement
   * - samples
     - at most 16,776,960
     - 24 bits
   * - degraded
     - at most 2 x 16,776,960 = 33,553,920
     - 26 bits

The bound 2^71 - 2^55 is reached by ``ew_re`` when every part of ``S`` and
``D_EW`` is -2^23, so 71 bits two's complement would not hold it. The
accumulators are 72 bits wide (MonAccW) and the result block carries each sum
extended to 128 bits, so no window can wrap. The two products of a sum are
added one at a time, and an intermediate value differs from a sample boundary
by one product of at most 2^46, which stays inside the same bound.

12. Covariance sums
===================

A cov window adds one product per slot pair at every integrated step. For
the samples ``x_a`` and ``x_b`` of slots ``s0 + a`` and ``s0 + b``, with
``a <= b``, entry ``(a, b)`` adds ``x_a conj(x_b)``, whose re and im are
given in interface section 3.4. The products of the 24-bit samples are
exact, and re and im are summed in 64-bit two's complement. Nothing is
rounded or saturated. The first integrated step of a window sets each entry
to its product instead of adding it. On the diagonal ``a = b`` the two
products of im are both ``a.q a.i``, so im is zero at every step and in the
block, and re is the power of the slot.

12.1 Bound per step
-------------------

Each part of a sample is a 24-bit two's complement value of magnitude at most
2^23, taken over every code as in section 11.1. A real product is at most
2^46 in magnitude, and re and im each add two products, so one step changes
an entry's re or im by at most 2^47.

12.2 Bound per window
---------------------

A window of ``N`` frames holds ``256 N`` steps, and the unit also closes it
when the sample count reaches ``256 N``, which matters only after a frame
preset. At ``N = 255`` a window integrates at most 65,280 steps, and a sum is
at most ``65,280 x 2^47 = (2^16 - 2^8) x 2^47 = 2^63 - 2^55`` in magnitude.
This is below 2^63 - 1, the largest 64-bit two's complement value. No sum
can wrap at any ``N`` from 1 to 255, and no saturation is needed. The bound
is reached by re when every part of both samples is -2^23 at every step. If
the two products of a sum are added one at a time, an intermediate value
differs from a step boundary by one product of at most 2^46 and stays inside
the same bound.

The widths of the values of a full window at ``N = 255`` are listed below.

.. list-table:: Covariance sum widths
   :header-rows: 1

   * - Value
     - Bound
     - Width
   * - re, im of every entry
     - magnitude at most 2^63 - 2^55
     - 64 bits two's complement (CovAccW)
   * - samples
     - at most 65,280
     - 17 bits, 32 in the header
   * - degraded
     - at most 9 x 65,280 = 587,520 (nine beats hold named slots at ``J = 16``
       and an odd first slot)
     - 20 bits, 32 in the header
