Fixed-point arithmetic
======================

The samples enter the block as unsigned 8-bit integers, and their rounding to 8 bits sets the precision that any later result can claim. Every accumulator and truncation of the block is sized so that its error stays below the effect of that rounding on the same quantity. The sums that feed the fit are aligned once to a common scale, accumulated exactly and normalized once before the solve, so no rounding happens inside a reduction. Both rules follow the early-accumulation path of *Hybrid Precision-Scalable Reduction Tree*, section "Architectural Structure and Core Operations".

Reference error
---------------

Rounding a sample to 8 bits moves it by at most half a step, which for a full-scale sample is a relative change of 0.5 / 255, about 2^-9. The same relative change carries into F, and into Q twice over, because Q grows with the square of the samples. The 8-bit effect on each quantity is therefore taken as

.. list-table::
   :header-rows: 1

   * - quantity
     - 8-bit effect
   * - F
     - 2^-9 relative
   * - Q
     - 2^-8 relative
   * - y = log2 F - 8 - log2 N - log2 n
     - 2^-9 / ln 2, about 2^-8.5, absolute
   * - U, proportional to Q
     - 2^-8 relative
   * - w, proportional to F^2 / U
     - 2^-7 relative

Averaged over the samples of a subband, the random part of the rounding shrinks with the square root of their number. At full scale with the largest window and 1,024 channels it is about 2^-18 in y, the same order as the log2 error. The statistical error of y, 1 / sqrt(w), always includes it.

Formats and bounds
------------------

Widths are those of the default build. The narrow and wide builds use the same rules with the widths of ``rtl/include/hvf_params.vh``.

.. list-table::
   :header-rows: 1

   * - stage
     - format
     - error
     - why it stays below the 8-bit effect
   * - integration sums S_on, S_1, S_2
     - 26 (8 fractional bits), 19 and 27-bit integers
     - none
     - exact
   * - F, Q and P
     - 64-bit signed with 8 fractional bits, 80-bit and 94-bit unsigned integers
     - none
     - exact
   * - log2 (hvf_log2)
     - inputs of up to 128 bits, a leading-one detect over the whole input, 21 mantissa bits after the leading one, 32 segments with quadratic interpolation, one sum rounded to nearest twice, to 16 fraction bits and, for y, to 20
     - 0.28 x 2^-15 at 16 fraction bits, of which 2^-17 is the final rounding, and 0.055 x 2^-15 at 20 (``make test-tb_hvf_log2``). Inputs within 2^-17 of 2^128 round to 128, which the signed output cannot hold, so they saturate 2^-16 below it and the error there is 0.5 x 2^-15
     - 2^-16.8 against 2^-8.5 for log2 F
   * - log2 U
     - the 117-bit log2 core, 16 fraction bits
     - 2^-15
     - 2^-15 against 2^-7.5 for log2 U
   * - y
     - 28 bits, 20 fraction bits, the 8 fraction bits of F taken off exactly
     - three logarithms of 2^-19 each, at most 0.077 x 2^-15 measured (``make test-tb_hvf_log__narrow``, seeds 1 to 4)
     - 2^-18.7 against 2^-8.5
   * - exp2 (hvf_exp2)
     - 32 segments with quadratic interpolation on 16 fraction bits, 18-bit mantissa rounded to nearest
     - 0.26 x 2^-16 relative
     - 2^-18 against 2^-7
   * - weight w
     - 18-bit mantissa, 8-bit signed exponent
     - at most 6.9 x 2^-16 relative from 2 log2 F, log2 U and log2 (N - 1) within 2^-15 each, the constant -1 + 2 log2 ln 2 rounded to 2^-17, and exp2. At most 1.82 x 2^-16 measured (``make test-tb_hvf_log__wide``)
     - 2^-13.2 against 2^-7
   * - weight alignment
     - each weight shifted once to the largest exponent of the job, 32 bits (18 mantissa bits and 14 guard bits)
     - at most 2^-31 of the largest weight
     - the largest weight itself is known only to 2^-7
   * - abscissa
     - x - m_x, 18 bits with 14 fraction bits, shifted left by a power of two that brings the job's span of x to 16 bits
     - none
     - exact
   * - ordinate
     - y - m_y, 29 bits with 20 fraction bits
     - none
     - exact
   * - centred moments
     - dx^2 exact with 28 fraction bits, dx^3, dx^4, dx r, dx^2 r and r^2 truncated to 32 fraction bits of the scaled abscissa, products with the weight exact, 96-bit accumulators
     - 2^-32 of a term of order one per subband
     - at most 2^-26 of the largest weight over 64 subbands, against 2^-7 through w
   * - means m_x and m_y
     - 14 and 20 fraction bits
     - any value near the mean serves, because the moments are exact about the value used
     - does not enter the result
   * - conversion to floating point
     - sign, 12-bit exponent, 32-bit mantissa, truncated
     - 2^-31 relative
     - below 2^-7 by 2^24
   * - solve by cofactors
     - one pipelined multiplier and one adder in the format above, truncated
     - 2^-31 per operation, raised by the cancellation of the cofactors, which centring keeps near 2:1
     - deviation from a float64 fit of the same inputs at most 2^-15 in the index
   * - divider
     - restoring, 33 quotient bits
     - 2^-31 relative
     - as the solve
   * - residual pass
     - fit coefficients with 20 fraction bits, residual 29 bits with 20 fraction bits, r^2 with 32 fraction bits
     - chi-square changes only in second order with the coefficients
     - below 0.01 in chi-square for weights up to 2^25
   * - index, curvature, amplitude
     - 32-bit signed, 16 fraction bits, rounded to nearest, saturating
     - 2^-17
     - 2^-17 against the tolerance of 0.005
   * - index error
     - square root as exp2 of half the log2 of the variance, 16 fraction bits
     - 2^-16 relative from the cores, plus 2^-17 absolute
     - the 2% tolerance holds for errors above 2^-17 / 0.02, about 0.0004
   * - chi-square
     - 32-bit unsigned, 8 fraction bits, saturating
     - 2^-9
     - below the 0.01 tolerance
   * - arrival weight alignment
     - each arrival weight shifted once to the largest arrival exponent among the subbands of the DM fit, 32 bits
     - at most 2^-31 of the largest arrival weight
     - as for the spectral weight
   * - delay constant and arrival
     - ``r - m_r``, 25 bits with 20 fraction bits, and ``tau' - m_tau``, 33 bits with 16 fraction bits, where ``tau' = tau + X_j / 2`` and ``m_tau`` is the mean of tau'
     - none
     - exact
   * - DM residual
     - ``dt - a - b dr`` with 24 fraction bits, b truncated to them, held to 2^11 rows
     - 2^-24 row
     - the arrivals tau' of the DM fit lie between ``-on / 2`` and ``on / 2 + X_j`` rows by the ARRIVAL rule, so they are within ``HVF_MAX_WINDOW`` (at most 1,024) rows of 0 and of each other
   * - DM moments
     - ``dr^2`` exact with 40 fraction bits, ``dr`` times the residual truncated to 32 and the squared residual to 36, products with the weight exact, 104-bit accumulators
     - 2^-32 of a term of order one per subband
     - as for the spectral moments
   * - DM line of the residual pass
     - a with 24 fraction bits, b with 28 in 48 bits
     - chi-square changes only in second order with the coefficients
     - the residual and moment truncations move the DM chi-square by at most 0.01 for arrival weights up to 2^17 over 64 subbands with residuals within three of their errors
   * - DM offset and arrival offset
     - 32-bit signed, 16 fraction bits, rounded to nearest, saturating
     - 2^-17
     - 2% of their errors is above 2^-17 for errors above 0.0004
   * - their errors
     - square root as exp2 of half the log2 of the variance, 16 fraction bits
     - 2^-16 relative from the cores, plus 2^-17 absolute
     - as for the index error
   * - DM chi-square
     - 24-bit unsigned, 8 fraction bits, saturating at 65,535.996
     - 2^-9
     - below the 0.01 tolerance

The tail makes tau' larger than tau by at most ``HVF_MAX_WINDOW / 2`` rows, and no width of the DM fit changes. The residual is held to 2^11 rows, twice the widest window, so no subband of the fit reaches the hold, neither in the means pass, whose residual is tau' itself, nor in the later passes. The hold therefore still bounds the DM accumulators. The largest term, the weight times the squared residual, takes 93 bits, and 64 of them take 99 bits, inside the 104 bits of the accumulator.

Delay interpolation
-------------------

In linear mode each on-pulse sample is weighted by an integer from 0 to 256, so ``S_on`` and F carry 8 fractional bits in both modes and stay exact. The widths below are those of the widest build parameters (window 1,024, 1,024 channels per subband), where N is at most 2,048 and N + W at most 3,072.

In this section and the next, W is the on-pulse width ``W_j = on + X_j`` of the subband. A window entry is valid only when ``on + tail <= HVF_MAX_WINDOW``, so ``W_j`` has the same bound as ``on`` had before tails, and every width at the widest build is unchanged.

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
     - format
   * - ``S_on``
     - at most 255 x 256 x 1,024, below 2^26
     - 26-bit unsigned, 8 fractional bits
   * - ``h_k``
     - at most 128 x 128 = 2^14
     - 15-bit unsigned
   * - X
     - ``N * S_on`` and ``256 * W * S_1`` each below 2^37
     - 38-bit signed, 8 fractional bits
   * - F
     - X times a 16-bit gain, summed over 1,024 channels
     - 64-bit signed, 8 fractional bits
   * - P
     - V below 2^38, ``h_k`` at most 2^14, gain squared below 2^32, 1,024 channels
     - 94-bit unsigned
   * - U
     - at most ``2^15 * W * (N + W) * Q``, below 2^(15 + 10 + 12 + 80)
     - 117-bit unsigned, formed exactly

The fraction ``f_k`` is the delay ``m * c_k / 2^20`` rounded to 1/256 row, so an edge weight is within 2^-9 row of the overlap that the table's delay gives. On a full-scale sample its error is at most 255 x 2^-9 = 0.498 of an input step, which is not more than the half step of the 8-bit rounding. The table's own resolution, ``m * 2^-21`` rows at DM code m, is a separate limit that the specification states.

In nearest mode F is 256 times the fluence numerator of the first release and U is ``2^15 * W * (N + W) * Q``, so y and w are unchanged except for the rounding of the logarithms.

Arrival sums
------------

The moment weight ``t_k(p)`` is at most ``256 * (W - 1)`` in magnitude, a 19-bit signed integer at the largest window. The widths below are those of the widest build parameters, where they are largest.

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
     - format
   * - ``M_k``
     - 255 times the sum of ``|t_k(p)|``, which is at most ``128 * W^2 + 512 * W``, below 2^35
     - 37-bit signed, 8 fractional bits
   * - T
     - ``M_k`` times a 16-bit gain, summed over 1,024 channels, times N below 2^12
     - 75-bit signed, 8 fractional bits
   * - ``U_T``
     - ``2^15 * W * Q`` with Q below 2^80 and W at most 2^10
     - 105-bit unsigned, formed exactly

Arrival, its weight and its error
---------------------------------

tau comes from a division of normalized mantissas and the weight from logarithms with 20 fraction bits, so the errors below are far inside the tolerances of the specification. The error of a logarithm is counted in units of 2^-19, the bound of each core output at 20 fraction bits.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - bound
     - measured (``make test-tb_hvf_log`` and its wide build, seeds 1 to 4)
   * - tau
     - 32-bit signed, 16 fraction bits, rounded to nearest, saturating at a magnitude of 2^15 - 2^-16 rows
     - ``|T|`` and F truncated to 24-bit mantissas and a 28-bit quotient truncated, together below 1.1 x 2^-22 relative, plus 2^-17 rows from the rounding
     - 0.034 x 2^-18 relative for ``|tau|`` of 256 rows or more, 0.50 x 2^-16 rows for ``|tau|`` up to 1 row
   * - lA
     - 34-bit signed, 20 fraction bits
     - three logarithms and log2 6 rounded to 2^-21, 3.25 units
     -
   * - lB
     - as lA
     - ``2 log2 |T| - 2 log2 F - 1 + log2 U``, 5 units
     -
   * - ``log2 (1 + 2^-d)``
     - d rounded to 16 fraction bits, ``1 + 2^-d`` with 40 fraction bits
     - 2 units from the rounding of d, whose effect is at most half its own, 5.8 units from the relative 2^-16 of exp2 at d = 0, and 1 unit for the logarithm
     -
   * - ``log2 w_tau``
     - 34-bit signed, 20 fraction bits, rounded to 16 for exp2
     - 17 units where B dominates, because the error of log2 F then enters four times, and 4 units more from the rounding to 16 bits, so 1.31 x 2^-15
     -
   * - ``w_tau``
     - 18-bit mantissa, 8-bit signed exponent
     - 1.82 x 2^-16 relative from its logarithm and 2^-16 from exp2, so 2.8 x 2^-16 against the tolerance of 2^-12
     - 0.86 x 2^-16 relative
   * - ``err_tau``
     - 32-bit unsigned, 16 fraction bits, rounded to nearest, saturating
     - half the error of ``log2 w_tau`` and the rounding of its exponent, 1.08 x 2^-16 relative, 2^-16 from exp2 and 2^-17 rows from the rounding
     - 1.04 x 2^-16 relative for ``err_tau`` of 1 row or more, and at most 0.50 of the tolerance of the specification

The largest subband S/N that the fit admits is that at which the spectral weight ``w = (S/N * ln 2)^2`` reaches 2^20, the limit of the chi-square tolerance, which is ``2^10 / ln 2``, about 1,477. The arrival weight is ``12 (S/N)^2 U / (N (W^2 - 1) U_T)`` when T = 0 and is largest at W = 2 and N = 2, where it is ``8 (S/N)^2`` in nearest mode and at most ``28 (S/N)^2`` in linear mode with P at its bound of ``2^14 * Q``. At S/N 1,477 that is 2^24.1 and 2^25.9, far inside the exponent's range, and ``err_tau`` is 1.28 x 10^-4 rows, about 8 units of its last place, so the 2^-16 rows of its tolerance dominate there. The rounding of tau to 2^-17 rows stays below a sixteenth of ``err_tau`` at every S/N up to this limit.

Index and the error of y
------------------------

The index is linear in the ordinates, b = sum c_i y_i, where c is the row of (A^T W A)^-1 A^T W that belongs to b, A has the columns 1, x and (running power law) x^2, and W holds the weights. Scaling every weight by one factor leaves c unchanged, so the effect of an error of y is set by the relative weights and the abscissae and not by the S/N level. Because the fit has a constant term, the c_i sum to zero and an error common to all subbands of a job, such as that of log2 N, does not move the index. With errors e_i of y the index therefore moves by at most G E, where G = ``sum |c_i|`` and E bounds the part of e_i that differs between subbands, which is the sum of the errors of log2 F and log2 n. The fit of the rounded inputs adds at most 2^-15, and the rounding of the index 2^-17.

The accepted bursts have an index from -10 to +10 and an S/N of 5 or more in every subband, with the same noise in every subband, so the weights follow the spectrum (w_i proportional to F_i^2). G was evaluated by ``dv/model/hvf_index_bound.py`` for 4 to 64 subbands of 32 channels and both fit modes on three kinds of table:

#. the L-band table of the top-level tests (1.2 to 1.5 GHz) with the reference frequency anywhere in the band and a curvature within 30,
#. the same table referenced to 1 GHz or 2 GHz, as the ``rpl-offset`` test does, with a curvature within 20,
#. the tables of the fit unit test, spans of 0.15 to 1.4 centred within 0.6 of the reference, with a curvature within 4.

.. list-table::
   :header-rows: 1

   * - table
     - G, power law
     - G, running power law
     - worst running power law
     - bound with y at 16 fraction bits
     - bound with y at 20 fraction bits
   * - L-band, reference in the band
     - 14
     - 141
     - 16 subbands, reference 1.2 GHz, index +10, curvature +30
     - 0.0024
     - 0.0006
   * - L-band, reference at 1 or 2 GHz
     - 14
     - 1,042
     - 32 subbands, reference 2 GHz, index -10, curvature +20
     - 0.0172
     - 0.0040
   * - fit unit test tables
     - 22
     - 854
     - 4 subbands, span 0.15 centred 0.6 from the reference, index -9, curvature -3
     - 0.0141
     - 0.0033

With the logarithms rounded to 16 fraction bits, E is 0.54 x 2^-15 (0.29 x 2^-15 for log2 F, 0.25 x 2^-15 for log2 n), and a running power law whose reference frequency lies outside the band could exceed the 0.005 tolerance by more than a factor of three. The logarithms that form y are therefore rounded to 20 fraction bits, and y is carried with 20 fraction bits into the fit, whose ordinate already has them. With each of these logarithms within 2^-19, E is 2^-18 and the worst bound is 0.0040, below the tolerance. The cores reach 0.059 x 2^-15 for log2 F and 0.036 x 2^-15 for log2 n, which gives 0.0031.

The fit unit test runs the worst case of the second table, on evenly spaced abscissae over the same span (G is 1,059 with 32 subbands), with y moved by 2^-18 in every subband, in the direction that moves the index, and compares the index with the float64 fit of the exact y (``make test-tb_hvf_fit``, figure ``fit_index_bound_case``). It measures 0.0037 on the default build (16 subbands), 0.0038 with 32 subbands and 0.0026 with 8. The same case with y rounded to 16 fraction bits and moved by up to 0.54 x 2^-15 measures 0.012.

Limits
------

The error of y enters chi-square in first order, through terms of the form sqrt(w) times the error of y. With 2^-15 logarithms, chi-square stays within its tolerance for subbands with w below about 2^20, a signal-to-noise ratio near 1,500, which is the limit the specification states. The index bound above covers spectra whose weights follow a power law or running power law. A running power law referenced well outside its band with a larger curvature than the tests use can still exceed it (G is 2,180 at 2 GHz with a curvature of 30, a bound of 0.0083), and so can weights concentrated on a few adjacent subbands, for which G approaches twice the inverse of their spacing in x.

A weight below 2^-31 of the largest weight of its job is dropped by the alignment. Such a subband changes a float64 fit by less than its weight ratio.
