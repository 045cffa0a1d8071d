Mutation testing
================

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each is a one-line fault
that is applied to a copy of the tree, never to the product, and run against the tests
named in its row. A fault is killed when one of those tests fails, its cycle watchdog
included. A fault that does not build, or whose line no longer holds the old text, counts
as a failure of the target, because it measures nothing.

``dv/mutants/draw.py`` drew the 30 lines once with ``shuf`` from a fixed random source,
half from control logic and half from datapath logic, across the channelizer, the front
end, the loops, frame sync and the epoch unit, the time side and the register block. It
leaves out reset values and generate conditions, because the first only set state that the
next cycles overwrite and the second are fixed by parameters. Each drawn line takes the
first operator of a fixed list that applies to it (``==`` and ``!=`` swapped, ``&&`` and
``||`` swapped, a comparison made inclusive, a constant bit inverted, an arithmetic shift
made logical, an add made a subtract, a negation removed). Later draws only add rows.

``make mutants`` runs the rows of the units listed in ``dv/mutants/enabled_units.txt``,
which are the units whose own tests pass, and fails on any fault that survives unless it
is listed in ``dv/mutants/waivers.txt`` with a reason. At most two may be waived.
