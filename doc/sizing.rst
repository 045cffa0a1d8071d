Word-length sizing
==================

Every multiplier of the block is sized by the method of *Implementation of a MPEG 1 Layer I
Audio Decoder with Variable Bit Lengths* (section 4.2, Calculation Methodology, and
section 4.3, Varying the Model Resolution). Each multiplication's operand and result word
lengths are swept against a double-precision model of the same arithmetic and scored by
the maximum absolute error and the RMS error. The chosen widths are named constants in the
units. The sections below give each unit's sweep, the make target that runs it and the
widths chosen.

.. include:: sizing/channelizer.rst
.. include:: sizing/front_end.rst
.. include:: sizing/loops.rst
.. include:: sizing/frame.rst
.. include:: sizing/time.rst
