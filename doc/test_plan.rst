Test plan
=========

The block is verified at the top level against one transaction-level, double-precision
reference model written from the specification, with directed and seeded random tests on
fixed seeds. The channelizer and the discipline loop, the hardest units numerically, also
have testbenches of their own, and a few units have unit checks where a top-level test
cannot reach a case. Every test is registered in a ``tests.mk`` file under ``dv/`` and run
by ``make test``, which runs them side by side and ends with a ``N passed, N failed`` line.
A test that fails and is listed in ``dv/known_failing.txt`` is reported but does not fail
the run, and each such test is described in the known issues.

Every testbench prints its own ``N passed, N failed`` line and exits non-zero on a failed
check, a failed assertion or its cycle watchdog. Assertions are on in every run.

Unit testbenches and checks
---------------------------

.. list-table::
   :header-rows: 1

   * - Folder
     - Unit
     - What it measures or checks
   * - ``dv/chz``
     - channelizer
     - added RMS error per used bin against a double-precision model of the same bank with
       full-scale and -40 dBFS tones and white noise (``make chz-report``), the response
       against ``scipy.signal.freqz``, bit-exact agreement with a fixed-point model,
       saturation and overflow flags, invalid and overrange pulses, coefficient RAM access
       rules, soft reset in traffic, random start state
   * - ``dv/front``
     - sequencer, sine table
     - slot timing and fixed latency for every bin, retune and reset of one channel with
       bit-identical tokens on the others, sine and cosine SFDR
   * - ``dv/loops``
     - timing and carrier recovery
     - acquisition and tracking on synthetic matched-filter samples at three symbol rates,
       the interpolator bit for bit against its sizing model, channel isolation
   * - ``dv/frame``
     - frame sync, ToA estimator, epoch unit
     - detection, flywheel, slip, CRC, ToA intercept against a double-precision fit, Es/N0,
       queue wait and overrun, channel reset inside a sync word
   * - ``dv/nco``
     - time NCO and edge generators
     - time continuity, codes against an independent prediction, rollover, saturation,
       jam and load
   * - ``dv/dpll``
     - discipline loop
     - the steady-state time error target at 0.1, 1 and 10 Hz against a double-precision
       loop (``make dpll-report``), update arithmetic, acquisition steps, saturation,
       preload, holdover
   * - ``dv/regs``
     - register block and record stream
     - every register's reset value and access type from the register header, PSLVERR
       cases, the collisions that cannot be timed from the ports (shadow write in the commit
       cycle, counter clear with an increment, W1C clear with an event), stream backpressure
       and drops, resets in traffic

The formal proofs (``make formal``) and the coverage and mutation runs are described in
the flow and mutation documents.

.. include:: test_plan_rx.rst
.. include:: test_plan_sys.rst
