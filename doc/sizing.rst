Word-length sizing
==================

Every multiplier of the block is sized by the method of *Implementation of a MPEG 1 Layer I
Audio Decoder with Variable Bit Lengths* (section 4.2, Calculation Methodology, and
section 4.3, Varying the Model Resolution). Each multiplication's operand and result word
lengths are swept against a double-precision model of the same arithmetic and scored by
the maximum absolute error and the RMS error. A product that is kept whole and never
rounded adds no error, so its sweep only has to show that no bit is lost. The chosen widths
are named constants in the units.

The table lists every multiplier of the RTL. The sweep column names the section of the
unit's word-length document that holds the figures, and the last column the make target
that reruns it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module and signal
     - Operands and result
     - Sweep
     - Make target
   * - channelizer
     - ``cbm_chz_window``, ``product`` (32 per channelizer)
     - 20-bit history sample x 18-bit coefficient, 38 bits, 28 kept
     - Window history samples, Window coefficients, Window products
     - ``make chz-sweep``
   * - channelizer
     - ``cbm_chz_cmul``, ``product`` (28 per channelizer)
     - 26-bit FFT sample x 20-bit twiddle, 46 bits, pairs rounded to 26 bits
     - FFT data and products, FFT twiddles
     - ``make chz-sweep``
   * - channelizer
     - ``cbm_chz_sdf``, ``twiddle``
     - 4-bit index x constant 2, 4 or 8, exact
     - exact, no sweep needed
     - none
   * - front end
     - ``cbm_sincos``, ``step_sin_q2``, ``step_cos_q2``
     - 10-bit table difference x 11-bit fraction, rounded to the table LSB
     - Sine table
     - ``make front-sweep``
   * - front end
     - ``cbm_mixer``, ``u_re_cos``, ``u_im_sin``, ``u_im_cos``, ``u_re_sin``
     - 24-bit bin sample x 18-bit sine or cosine, 42 bits, rounded to 18 bits
     - Mixer multiplier
     - ``make front-sweep``
   * - front end
     - ``cbm_mf``, ``u_product``
     - 19-bit pre-added pair x 18-bit coefficient, 37 bits, 42-bit sum rounded to 18 bits
     - Matched-filter multipliers
     - ``make front-sweep``
   * - loops
     - ``cbm_timing``, ``s4_m3_q``, ``s6_m2_q``, ``s8_m1_q``, each shared by both parts
     - Horner sum x upper 16 bits of the fraction, 28 x 17 bits
     - Farrow interpolator
     - ``make loops-sweep``
   * - loops
     - ``cbm_timing``, ``s9_scaled_q``
     - Horner result x 18-bit one sixth
     - Farrow interpolator
     - ``make loops-sweep``
   * - loops
     - ``cbm_timing``, ``s2_c1``, ``s2_c2``, ``s2_c3``
     - 18-bit samples x constants 2, 3 and 6 into 23-bit coefficients
     - Farrow coefficients
     - ``make loops-sweep``
   * - loops
     - ``cbm_timing``, ``s13_square_q``, ``s13_cross_q``, ``s13_dot_q``; ``cbm_carrier``,
       ``c3_product_q``
     - 18-bit interpolants, 36 and 37 bits kept whole
     - Detector normalization (full width)
     - ``make loops-sweep``
   * - loops
     - ``cbm_timing``, ``s15_shared_q``; ``cbm_carrier``, ``c6_shared_q``, ``c6_balance_q``
     - 39-bit detector sum x 8-bit reciprocal, kept whole
     - Detector normalization
     - ``make loops-sweep``
   * - loops
     - ``cbm_timing``, ``s17_gain_q``; ``cbm_carrier``, ``c8_phase_gain_q``, each shared by
       the proportional and integral terms
     - 16-bit normalized error x 11-bit mantissa, 28 bits kept whole
     - Loop arithmetic (full width)
     - ``make loops-sweep``
   * - loops
     - ``cbm_carrier``, ``c2_amp_product_q``
     - 18-bit sample x 9-bit soft symbol scale, shifted and saturated to 16 bits
     - Soft symbol scale
     - ``make loops-sweep``
   * - loops
     - ``cbm_carrier``, ``c4_scaled_square_q``
     - 16-bit scaled soft symbol squared, 32 bits, rounded to the soft symbol power
     - Soft symbol power
     - ``make loops-sweep``
   * - frame
     - ``cbm_framesync``, ``u_power_square``
     - 24-bit power squared, 48 bits kept whole
     - Es/N0
     - ``make test-frame_sweep``
   * - frame
     - ``cbm_framesync``, ``u_corr_square``, ``u_thresh_square``, ``u_thresh_level``
     - 18-bit correlation squared (36 bits), 16-bit threshold squared, 32-bit square x 30-bit
       level (62 bits), all kept whole
     - Sync threshold (exact)
     - ``make test-frame_sync_rates``
   * - frame
     - ``cbm_epoch_arith``, ``num_q``, ``part_q``, ``delta_full_q``
     - intercept constants 254 and 6, and 16 times the frame offset, 58 and 57 bits
     - Time of arrival
     - ``make test-frame_sweep``
   * - frame
     - ``cbm_epoch_arith``, shift-add multiplier into ``offset_q``, ``m2_square_q``,
       ``diff_q``
     - 64 x 40 bits, one bit of the second operand per cycle
     - Time of arrival, Es/N0
     - ``make test-frame_sweep``
   * - time
     - ``cbm_edge``, ``product4`` (``u_code_product``)
     - 24-bit distance x 32-bit code scale, rounded to a code
     - Edge code
     - ``make time-sweep``
   * - time
     - ``cbm_dpll``, ``product_high_q``, ``product_low_q``
     - 40-bit phase error x 24-bit gain mantissa, one mantissa bit per cycle
     - Loop gains and integrator, Gain terms
     - ``make time-sweep``
   * - time
     - ``cbm_refsel``, ``base_q``
     - 10-bit epoch index x 30-bit period into 44 bits, one index bit per cycle
     - Time-side word lengths (exact)
     - ``make test-dpll_product_sweep``
   * - time
     - ``cbm_toa``, ``sum1_next_q``
     - 63 x the new position in the 48-bit sliding sum
     - Time-side word lengths (exact)
     - ``make test-dpll_product_sweep``
   * - transmitter
     - ``cbm_tx_shape``, ``u_arg_product``
     - 29-bit distance x 33-bit reciprocal, 62 bits, argument kept to 24 fraction bits
     - Argument product
     - ``make test-tx_sweep``
   * - transmitter
     - ``cbm_tx_shape``, ``u_slope_product``
     - 13-bit slope x 13-bit interval fraction, 26 bits kept whole
     - Pulse table and slope products
     - ``make test-tx_sweep``
   * - transmitter
     - ``cbm_tx_interp``, ``g_tap[*].u_product`` (9)
     - 20-bit baseband x 20-bit coefficient, 40 bits, sum rounded to 20 bits
     - Interpolator products
     - ``make test-tx_sweep``
   * - transmitter
     - ``cbm_tx_mix``, ``u_gain_product``
     - 20-bit sample x 17-bit gain, 37 bits, rounded to a 24-bit scaled sample
     - Output products
     - ``make test-tx_sweep``
   * - transmitter
     - ``cbm_tx_mix``, ``u_carrier_product``
     - 24-bit scaled sample x 18-bit cosine, 42 bits, rounded to 8 fraction bits of a code
     - Output products
     - ``make test-tx_sweep``
   * - equalizer
     - ``cbm_eq_filter``, ``g_mul[*].u_mul`` (12)
     - 28-bit tap or 27-bit error part x 19-bit mid regressor, 47 bits, output terms kept to
       12 fraction bits and tap updates rounded to 12 fraction bits
     - Word lengths
     - ``make eq-sweep``
   * - equalizer
     - ``cbm_eq_filter``, ``u_amp_mul``
     - 24-bit amplitude x 19-bit reference, rounded to 4 fraction bits
     - Word lengths
     - ``make eq-sweep``

.. include:: sizing/channelizer.rst
.. include:: sizing/front_end.rst
.. include:: sizing/loops.rst
.. include:: sizing/frame.rst
.. include:: sizing/time.rst
.. include:: sizing/equalizer.rst
.. include:: sizing/transmit.rst
