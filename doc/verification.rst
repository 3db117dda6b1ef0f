============
Verification
============

Mutants
=======

Mutants measure whether the tests notice a fault in the RTL. Each mutant is a
deliberate test bug of one line, and it is applied only to a copy of the tree.
The design itself never carries a switch for it.

Lines are drawn by ``scripts/draw_mutants.py`` from the RTL files of the named
units (``rtl/hrs_<unit>.sv`` and ``rtl/hrs_<unit>_*.sv``). The script sorts the
lines that an operator can change into control logic (state machines, enables,
handshakes, counters and pointers) and datapath, and draws half of the faults
from each class with ``shuf``. The random source of ``shuf`` is the fixed file
``scripts/mutant_random_source.txt``, so a draw can be repeated. A line is drawn
once, and lines already in the table are left out of later draws.

Each drawn line gets one fault from the operators of the table below, taken in
turn among those that change the line.

.. table:: Fault operators

   ===========================  =============================================
   Operator                     Example
   ===========================  =============================================
   invert a condition           ``if (x)`` becomes ``if (!(x))``
   swap ``==`` and ``!=``       ``a == b`` becomes ``a != b``
   off-by-one on a constant     ``2'd1`` becomes ``2'd2``
   replace ``&`` with ``|``     ``a && b`` becomes ``a || b``
   drop a term of an add        ``a + b`` becomes ``a``
   swap ``+`` and ``-``         ``a + b`` becomes ``a - b``
   stuck at 0 or 1              the right-hand side becomes ``'0`` or ``'1``
   swap two mux inputs          ``s ? a : b`` becomes ``s ? b : a``
   ===========================  =============================================

Rows are appended to ``dv/mutants.tsv`` and never rewritten. The table holds
the columns id, unit, file, line, old text, new text and the test that should
catch the fault.

``make mutants UNITS="fft deskew"`` runs the rows of the named units through
``scripts/run_mutants.py``. Every row is applied to its own copy of the tree in
``build/mutants/<id>/``, and its test is run there on the team simulator. The
verdicts are listed in the table below.

.. table:: Mutant verdicts

   ==================  =========================================================
   Verdict             Condition
   ==================  =========================================================
   killed              a run fails, the testbench's cycle watchdog included
   survived            every run passes
   does not build      the copy does not compile, which is not a kill
   timed out           a run passes its wall-clock limit, which is not a kill
   stale               the line no longer holds the old text
   ==================  =========================================================

A mutant that survives because it does not change the behaviour (an equivalent
mutant) stays in the table with its verdict.
