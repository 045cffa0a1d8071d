Channelizer word lengths
========================

Every multiplication in the channelizer was sized by the method of *Implementation of a
MPEG 1 Layer I Audio Decoder with Variable Bit Lengths* (section 4.2, Calculation
Methodology, and section 4.3, Varying the Model Resolution): the word length of one
multiplication is varied while the others stay at their chosen values, the result is
compared with a double-precision model, and each setting is scored by the maximum
absolute and the RMS error.

The sweep runs on a Python model of the same arithmetic, bit for bit
(``dv/chz/chz_fixed.py``), because it is far faster than simulation. The model reads the
chosen widths from ``cbm_chz_pkg``, and ``make test-chz_noise`` replays the testbench's
ADC samples through it and requires every delivered bin to equal the RTL's, so the model
stands for the design. ``make chz-sweep`` runs the sweep (``dv/chz/wordlength_sweep.py``)
and prints the tables below.

Each setting is run on 320 frames of three signals: a full-scale tone and a -40 dBFS tone
at 5.3 bin spacings, and white Gaussian noise of 2048 LSB RMS (seed 1), all through DC
removal at shift 10. Errors are in output LSBs and are taken in the worst of the used
bins 1 to 15. The margin is how far the RMS error lies below the ADC quantization noise in
a bin (18.22 LSB RMS for the delivered prototype, see the channelizer specification). The
target is a margin of 12 dB or more, which is an RMS error of 4.58 LSB or less. Except in
the coefficient and history sweeps, the reference uses the stored 18-bit coefficients and
takes the history samples as they leave the DC stage, so each table shows the window and
FFT arithmetic alone. The history sweep compares the whole channelizer with a
double-precision DC removal and filter bank.

Multipliers
-----------

Each channelizer holds 32 window multipliers and 28 twiddle multipliers, all built on the
shared pipelined multiplier. The twiddle index of the single-path delay feedback stages is
also written as a product, of the 4-bit sample index and the constant step 2, 4 or 8. It is
exact and reduces to wiring, so it has no sweep. The DC loop scales by shifts only.

.. list-table::
   :header-rows: 1

   * - Module
     - Signal
     - Operands and result
     - Sweeps (``make chz-sweep``)
     - Error at the chosen widths, worst signal, max / RMS (LSB)
   * - ``cbm_chz_window``, 32 per channelizer
     - ``product`` of ``g_product[p].u_mul``, floored to ``kept_product``
     - 20-bit history sample x 18-bit coefficient, 38-bit product, 28 bits kept
     - window history samples, window coefficients, window products
     - 2.66 / 1.43 for window and FFT, 4.34 / 1.94 for the whole channelizer
   * - ``cbm_chz_cmul``, 4 per instance, one instance in FFT stage 1 and one in stages 2 to 4
       of each lane
     - ``product`` of ``g_product[t].u_mul``, summed in pairs into ``sum_re`` and ``sum_im``
     - 26-bit FFT sample x 20-bit twiddle, 46-bit products, 47-bit sums rounded to 26 bits
     - FFT data and products, FFT twiddles
     - 2.66 / 1.43 for window and FFT
   * - ``cbm_chz_sdf``, stages 2 to 4 of each lane
     - ``twiddle``
     - 4-bit index x constant 2, 4 or 8, exact
     - none
     - none

In FFT stage 1 the data has no imaginary part, so two of the four products are zero and
synthesis removes them.

Stage budget
------------

The DC stage's rounding of the history samples to four fraction bits is the largest single
error. The history sample is also the window multipliers' data operand, and its sweep is
the next table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - DC removal alone
     - 3.09 / 1.30
     - 3.55 / 1.81
     - 3.06 / 1.14
     - 20.1
   * - window and FFT at the chosen widths
     - 2.66 / 1.43
     - 1.77 / 0.95
     - 2.56 / 0.80
     - 22.1
   * - whole channelizer
     - 3.95 / 1.89
     - 4.34 / 1.94
     - 3.81 / 1.40
     - 19.4

Window history samples
----------------------

The history sample keeps 16 integer bits (the ADC's 14 and two of headroom) and a swept
number of fraction bits. The window's product drop and branch-sum shift move with the
fraction, so the branch LSB stays the same. The reference is the double-precision DC
removal and filter bank on the same ADC samples, so the error includes the DC stage's own
rounding. Three fraction bits fail the -40 dBFS tone, and four (20 bits) meet every signal
with 19.4 dB of margin.

.. list-table::
   :header-rows: 1

   * - Bits (fraction)
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - 18 (2)
     - 14.32 / 4.80
     - 11.75 / 10.11
     - 14.35 / 4.62
     - 5.1
   * - 19 (3)
     - 6.60 / 2.71
     - 9.23 / 5.40
     - 6.60 / 2.54
     - 10.6
   * - 20 (4)
     - 3.95 / 1.89
     - 4.34 / 1.94
     - 3.81 / 1.40
     - 19.4
   * - 21 (5)
     - 3.00 / 1.56
     - 3.52 / 1.18
     - 2.73 / 0.97
     - 21.3
   * - 22 (6)
     - 2.68 / 1.47
     - 2.28 / 0.85
     - 2.45 / 0.86
     - 21.9

Window coefficients
-------------------

The coefficient RAM is 18 bits wide. This sweep rounds the unrounded prototype to fewer
bits and compares with a model that uses the unrounded prototype, so it measures the
coefficients' own rounding. That error follows the signal rather than the ADC noise, which
is why even 18 bits stay below the 12 dB margin for a full-scale tone. It is a change of
the prototype's response and not added noise: the channelizer target compares with a
model of the stored coefficients, and the stopband of the 18-bit prototype is -77.4 dB,
the same as that of the unrounded design to 0.05 dB. The response test checks the stored
prototype against ``scipy.signal.freqz``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - 10
     - 2693.68 / 2014.64
     - 27.59 / 20.18
     - 1303.98 / 426.03
     - -40.9
   * - 11
     - 1308.14 / 955.07
     - 13.60 / 9.62
     - 655.63 / 221.36
     - -34.4
   * - 12
     - 750.50 / 603.78
     - 8.04 / 5.92
     - 356.36 / 106.09
     - -30.4
   * - 13
     - 236.32 / 199.91
     - 3.39 / 2.13
     - 165.97 / 56.17
     - -20.8
   * - 14
     - 159.76 / 101.51
     - 2.67 / 1.38
     - 71.68 / 25.98
     - -14.9
   * - 15
     - 86.94 / 64.48
     - 2.65 / 1.05
     - 40.71 / 13.47
     - -11.0
   * - 16
     - 43.03 / 29.37
     - 1.87 / 0.90
     - 17.16 / 6.29
     - -4.1
   * - 17
     - 21.01 / 15.76
     - 1.72 / 0.83
     - 10.27 / 3.58
     - 1.3
   * - 18
     - 10.44 / 6.88
     - 1.79 / 0.95
     - 6.15 / 1.90
     - 8.5

Window products
---------------

Each 18 x 20-bit product is floored to the kept width before the branch sum, and half an
LSB per product is added back once per branch. Products can be cut to 26 bits before the
error grows. The design keeps 28 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - 38
     - 2.66 / 1.42
     - 2.06 / 0.94
     - 2.56 / 0.81
     - 22.2
   * - 36
     - 2.66 / 1.42
     - 2.06 / 0.94
     - 2.56 / 0.81
     - 22.2
   * - 34
     - 2.66 / 1.43
     - 2.06 / 0.93
     - 2.56 / 0.81
     - 22.1
   * - 32
     - 2.66 / 1.42
     - 2.06 / 0.94
     - 2.56 / 0.81
     - 22.1
   * - 30
     - 2.66 / 1.44
     - 2.06 / 0.94
     - 2.56 / 0.78
     - 22.1
   * - 28
     - 2.66 / 1.43
     - 1.77 / 0.95
     - 2.56 / 0.80
     - 22.1
   * - 26
     - 2.53 / 1.45
     - 1.87 / 0.89
     - 1.94 / 0.83
     - 22.0
   * - 24
     - 3.56 / 1.66
     - 3.30 / 1.29
     - 3.18 / 1.11
     - 20.8
   * - 22
     - 9.89 / 3.96
     - 7.88 / 4.34
     - 10.73 / 3.40
     - 12.5

FFT data and products
---------------------

The FFT keeps its data, and rounds every twiddle product, at a fixed LSB through all five
stages, with the guard bits below the 24-bit output that this table varies. The branch sum
is rounded to the same LSB. 26 bits (two guard bits) keep the FFT well inside its share of
the budget, where 24 bits would spend most of it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - 24
     - 6.42 / 2.63
     - 6.18 / 3.27
     - 6.93 / 2.64
     - 14.9
   * - 25
     - 4.65 / 1.73
     - 3.45 / 1.54
     - 3.76 / 1.44
     - 20.5
   * - 26
     - 2.66 / 1.43
     - 1.77 / 0.95
     - 2.56 / 0.80
     - 22.1
   * - 27
     - 2.12 / 1.35
     - 1.29 / 0.58
     - 1.44 / 0.58
     - 22.6
   * - 28
     - 1.96 / 1.30
     - 0.93 / 0.48
     - 1.15 / 0.50
     - 22.9

FFT twiddles
------------

Twiddles have two integer bits, so that 1 and i are exact, and the rest are fraction bits.
The twiddle error scales with the signal, so the full-scale tone sets the width. 18 bits
fail, and 20 bits meet the target with 22 dB of margin.

.. list-table::
   :header-rows: 1

   * - Bits
     - Full-scale tone, max / RMS
     - -40 dBFS tone, max / RMS
     - White noise, max / RMS
     - Worst margin (dB)
   * - 14
     - 138.49 / 128.95
     - 2.60 / 1.55
     - 69.43 / 25.35
     - -17.0
   * - 16
     - 17.54 / 15.51
     - 1.76 / 0.88
     - 10.89 / 3.77
     - 1.4
   * - 18
     - 6.24 / 4.80
     - 2.05 / 0.94
     - 2.86 / 1.06
     - 11.6
   * - 20
     - 2.66 / 1.43
     - 1.77 / 0.95
     - 2.56 / 0.80
     - 22.1
   * - 22
     - 2.15 / 0.77
     - 1.77 / 0.93
     - 2.42 / 0.79
     - 25.8
   * - 24
     - 2.15 / 0.78
     - 1.77 / 0.93
     - 2.42 / 0.79
     - 25.8
   * - 26
     - 2.15 / 0.78
     - 1.77 / 0.93
     - 2.42 / 0.78
     - 25.8

Chosen widths
-------------

.. list-table::
   :header-rows: 1

   * - Name in ``cbm_chz_pkg``
     - Value
     - Meaning
   * - ``DcFracW``
     - 24
     - fraction bits of the DC estimate
   * - ``DcAccW``
     - 40
     - width of the DC estimate
   * - ``WinProdDrop``
     - 10
     - bits floored off each 38-bit window product, which leaves 28
   * - ``WinOutShift``
     - 15
     - branch-sum LSB, in product LSBs
   * - ``WinOutW``
     - 22
     - branch-sum width
   * - ``FftW``
     - 26
     - FFT data width, two guard bits below the output
   * - ``TwW``
     - 20
     - twiddle width, 18 fraction bits

The history sample (``HistW`` 20, ``HistFracW`` 4) and the coefficient (``WinCoefW`` 18)
are named in ``cbm_pkg``, because the coefficient store's port and the testbenches use
them as well.
