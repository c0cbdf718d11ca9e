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
   * - y = log2 F - log2 N - log2 n
     - 2^-9 / ln 2, about 2^-8.5, absolute
   * - w, proportional to F^2 / Q
     - 2^-7 relative

Averaged over the samples of a subband, the random part of the rounding shrinks with the square root of their number. At full scale with the largest window and 1,024 channels it is about 2^-18 in y, below the log2 error. The statistical error of y, 1 / sqrt(w), always includes it.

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
     - 18, 19 and 27-bit integers
     - none
     - exact
   * - F and Q
     - 56-bit signed and 80-bit unsigned integers
     - none
     - exact
   * - log2 (hvf_log2)
     - 21 mantissa bits after the leading one, 32 segments with quadratic interpolation, result with 16 fraction bits rounded to nearest
     - 0.29 x 2^-15, of which 2^-17 is the final rounding
     - 2^-16.8 against 2^-8.5 for log2 F
   * - y
     - 24 bits, 16 fraction bits
     - three logarithms, at most 0.72 x 2^-15 measured
     - 2^-15.5 against 2^-8.5
   * - exp2 (hvf_exp2)
     - 32 segments with quadratic interpolation on 16 fraction bits, 18-bit mantissa rounded to nearest
     - 0.26 x 2^-16 relative
     - 2^-18 against 2^-7
   * - weight w
     - 18-bit mantissa, 8-bit signed exponent
     - 2.2 x 2^-16 relative, from six logarithms, the rounded constant 2 log2 ln 2 and exp2
     - 2^-14.9 against 2^-7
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

Limits
------

The log2 error of y enters chi-square in first order, through terms of the form sqrt(w) times the error of y. With the log2 accuracy of the specification, chi-square stays within its tolerance for subbands with w below about 2^20, a signal-to-noise ratio near 1,500. In the same way, the index of a running power law whose index error is of order one moves by a few thousandths from the rounding of y to 16 fraction bits alone. Both are effects of the interface formats, not of the fit, and a fit of the rounded inputs agrees with float64 to within 2^-15.

A weight below 2^-31 of the largest weight of its job is dropped by the alignment. Such a subband changes a float64 fit by less than its weight ratio.
