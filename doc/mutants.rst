Mutation testing
================

Mutation testing measures whether the unit tests notice a wrong line of RTL.
Thirty one-line faults are placed on lines drawn at random across the RTL
units, half of them in control logic and half in data logic. Each fault is
applied to a copy of ``rtl/`` and ``dv/`` under ``build/mutants`` and run
against one test, which must fail. The faults are deliberate test bugs that
exist only in those copies. None of them is a parameter, define or switch of
the product.

The faults are kept in ``dv/mutants/mutants.tsv``, one row each. The table is
committed before any of its rows is run. A row is retired only when its mutant
does not build or its line is gone, and a later draw only adds rows. Every
unit's own unit tests pass, so every row that is not retired runs in CI
through ``make mutants``.

Candidate lines
---------------

Lines are drawn from every ``rtl/lbn_*.sv`` file except the packages, the bound
checkers and the top (``lbn_d2d.sv``). A candidate line is an ``if``
condition, an assignment (continuous, blocking or nonblocking) or a
``return``, including the continuation lines of a statement that spans several
lines. Declarations, port lists, instances, loop headers, case labels and
elaboration checks are not candidates.

A line is control when it is an ``if`` condition or belongs to an assignment
that meets one of these rules:

* it sits in the ``if (!rst_n)`` branch of a flop block,
* its right-hand side is a constant alone (a clear or a default),
* it counts its own target up or down by one,
* the name of its target ends in ``valid``, ``ready``, ``en``, ``enable``,
  ``req``, ``ack``, ``grant``, ``pop``, ``push``, ``flush``, ``stall``,
  ``busy``, ``full``, ``empty``, ``state``, ``start``, ``done``, ``hold``,
  ``up``, ``down``, ``ok``, ``hit`` or ``sel``, or contains ``cnt``,
  ``count``, ``ptr``, ``credit``, ``avail``, ``timer`` or ``wait`` (stage
  suffixes such as ``_q`` and ``_d`` are ignored),
* the statement holds a comparison, ``&&``, ``||`` or ``?:``.

Every other candidate line is data. A multi-line statement takes one kind for
all its lines.

Operators
---------

A fault changes one operator or one constant of a line. Only the condition of
an ``if`` line and the right-hand side of an assignment are changed, and
nothing inside a bit select, a cast width or a replication count is changed.
The changes a line offers are listed in this operator order, and the change
taken is the one at position (line number modulo the number of changes).

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - equality
     - ``==`` to ``!=``, ``!=`` to ``==``
   * - relational
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
   * - logical
     - ``&&`` to ``||``, ``||`` to ``&&``
   * - bitwise
     - binary ``&`` to ``|``, binary ``|`` to ``&``, ``^`` to ``|``
   * - arithmetic
     - binary ``+`` to ``-``, binary ``-`` to ``+`` (so ``+ 1`` becomes ``- 1``)
   * - negation
     - a ``!`` or ``~`` removed
   * - constant
     - bit 0 of a literal flipped (``'0`` to ``'1``, ``3'd4`` to ``3'd5``),
       which in a reset branch flips the reset value
   * - condition
     - the whole condition of a one-line ``if`` forced to ``1'b0``

Drawing
-------

``dv/mutants/draw.sh`` lists and classifies the candidate lines, shuffles the
control and the data lines separately with ``shuf --random-source`` and walks
each shuffled list until it has 15 rows. A line with no applicable change, or
one whose text is already in the table, is skipped and the next line is
drawn. The random source is a byte stream from Python's ``random`` module
seeded with ``lambarene-d2d-mutants-<first id>-<kind>``, so a draw is
reproduced exactly from the same sources and the same coreutils.

The script refuses to run when the table exists. ``draw.sh --add N`` appends
``N`` rows (half control, rounded up) with ids after the last one, drawn with
the seed of their first id. ``--kind control`` or ``--kind data`` draws all
``N`` rows of that kind, which is how a retired row is replaced by one of its
own kind.

A draw for new logic names its files with ``--file`` (once per file) and can
give ``--since REV``, which keeps only the lines added or changed since the
commit ``REV``. Both options narrow the candidate lines before the shuffle, and
the seed and the walk stay those of any other draw.

Each row names one test. It is the unit testbench named after the file
(``lbn_<name>_tb``), else ``lbn_wrappers_tb`` for a wrapper, else the
smallest unit testbench whose file list contains the file. A line under an
``ifdef`` is given only a testbench whose file list sets the macro the way the
line needs (``lbn_ram_macro_tb`` for the ``LBN_RAM_MACROS`` tile path). A file
that no unit testbench contains is given the first top-level test, named as in
``make test`` (``top_smoke_1``).

.. list-table:: ``dv/mutants/mutants.tsv``
   :header-rows: 1

   * - Column
     - Contents
   * - ``id``
     - row number, never reused
   * - ``file``
     - RTL file, relative to the repository root
   * - ``line``
     - line number at the time of the draw
   * - ``kind``
     - ``control`` or ``data``
   * - ``old``
     - the line as drawn, without its indentation
   * - ``new``
     - the line with the fault
   * - ``test``
     - the test that must catch the fault
   * - ``status``
     - ``drawn``, ``retired``, or the last recorded result in lower case
   * - ``above``, ``below``
     - the four nearest code lines above and below the drawn line, without
       indentation and with whitespace runs as one space, joined by a literal
       ``\n``

Running
-------

``make mutants`` runs ``dv/mutants/run.sh`` on every row, and ``.ci/run``
calls it after ``make test``. Ids given on the command line run only those
rows, and ``--record`` writes each result into the ``status`` column. The
script takes one snapshot of ``rtl/`` and ``dv/``. For every test named in the
table it builds and runs the unmutated copy, and for every row it builds a
copy with the fault and runs the row's test alone. A test that passed in the
last ``make test`` of the same build folder is taken as its own baseline
without a new build, as long as no file of ``rtl/`` or ``dv/`` is newer than
that run's ``build/logs/results.txt``. Builds use the Verilator
flags of ``dv/run_tests.sh`` and runs use its plusargs, with a wall-clock limit
of 1200 s (``TIMEOUT``). Logs are kept in ``build/mutants/logs``.

Each build is one Verilator process followed by a C++ compile, and the
Verilator step is single-threaded, so the step is fastest with many builds at
once and few compile jobs each. ``JOBS`` (default ``nproc``) builds and runs go
in parallel, each with ``VJOBS`` compile jobs (default 2 here, against 4 in
``make test``). Baselines and mutants share one queue, and every copy is
removed once its result is written. When ``ccache`` is installed, the compiles
go through it with the cache of ``make test`` (``build/ccache``), which serves
the objects of the Verilator runtime that every build compiles.

.. list-table:: Results
   :header-rows: 1

   * - Result
     - Meaning
   * - ``KILLED``
     - the test failed: nonzero exit, a ``FAIL`` line, no ``PASS`` line, or a
       failed assertion (the cycle watchdog counts)
   * - ``SURVIVED``
     - the test passed with the fault in place
   * - ``TIMEOUT``
     - the wall-clock limit was reached, counted as a survivor
   * - ``NO-BUILD``
     - the copy did not build
   * - ``LINE-GONE``
     - no line of the file holds the old text
   * - ``AMBIGUOUS``
     - several lines hold the old text and the neighbours do not pick one
   * - ``UNCHECKED``
     - the test fails without a fault, so the row is not judged

The script prints ``N killed, N survived, N retired rows not run`` and exits
nonzero when any survivor is not waived, any row is unchecked, or any row is
``NO-BUILD``, ``LINE-GONE`` or ``AMBIGUOUS``.

An edit above a drawn line moves it, so a fault is placed by its text and
never by its line number. Lines are compared without indentation and with
every run of whitespace taken as one space. When exactly one line of the file
holds the ``old`` text, the fault goes there. When several do (a reset branch
such as ``if (!rst_n) begin``, or the same assignment in two branches), each
of them is scored by how many of the row's recorded neighbours are found
among its own eight nearest code lines on the same side, and the fault goes
on the line with the highest score. A tie, or no neighbour found at all, is
refused. The result line names the line used when it is not the recorded one
(``line 132 moved to 158``). The recorded line number in the table is not
rewritten.

Before anything is built, ``run.sh`` places every selected row on the
snapshot and prints each row that cannot be placed. The other rows still
run, and the row ends as ``LINE-GONE`` (no line holds its text) or
``AMBIGUOUS`` (the neighbours do not settle it), both of which fail the step.
A row is never skipped because its text moved or vanished. It is retired by
setting its ``status`` to ``retired``, which ``run.sh`` prints as
``RETIRED`` and does not run, and a replacement of the same kind is drawn with
``draw.sh --add 1 --kind <kind>``.

A survivor gets a new test case in the owning unit testbench, or is shown
equivalent with eqy or mcy. ``dv/mutants/equiv.sh ID`` runs eqy on the
unit's own module, with and without the fault, at its default parameters and
with the RAM wrappers as black boxes. At most two survivors are waived, in
``dv/mutants/waivers.tsv`` (``id`` and ``reason``, one row each). The script
refuses a waiver without a reason and more than two waivers.

Results
-------

The 30 rows of the first draw were run once, against the sources they were
drawn from. 25 were killed and 5 survived. No survivor is waived and none is
equivalent, because each one changes a unit output, so ``make mutants``, and
with it CI, fails until the owning testbenches have the cases below. Rows 2,
4, 8 and 20 have since been killed by new unit cases (row 2 now names
``lbn_credit_mgr_tb``), and row 30 still survives.

Row 27 is retired, because its line was rewritten (``cost_q`` became
``cost_pick``), and row 31, a data row in ``lbn_ingress.sv``, was drawn in its
place with ``draw.sh --add 1 --kind data``. On the current sources, placed by
text and neighbours, rows 3, 5, 10, 23, 24, 25, 26 and 29 sit on another line
than the recorded one and every other row on its recorded line. Before the
neighbours were recorded, rows 3 and 29 went to the nearest line with their
text, and in both cases that was another statement than the one drawn
(another reset branch of ``lbn_arbiter.sv``, and the sizing of a one-block
memory read instead of that of an atomic).

The whole table was then run by ``make mutants`` on the sources of this
landing, in a clean clone with the flags of ``dv/run_tests.sh``: every
baseline passed, 30 rows were killed, none survived and row 27 was not run
(retired). The step took 968 s of wall time on eight cores.

After the cut-through data path was merged, no line of ``lbn_ingress.sv``
holds the text of row 10 and none of ``lbn_flit_packer.sv`` that of row 16,
and the neighbours of row 3 no longer pick one reset branch of
``lbn_arbiter.sv``. The three rows are retired, and rows 32 and 33 (control)
and 34 (data) were drawn in their place with ``draw.sh --add``. On the merged
sources ``dv/mutants/run.sh`` killed rows 14, 24, 28, 29, 33 and 34 with every
baseline passing. Row 32 survived ``lbn_credit_mgr_tb`` and is killed by the
case in the table below. Rows 5, 23, 25 and 31 run ``lbn_ingress_tb``. They
were placed with ``mutate.py`` and run outside ``run.sh``, with the Verilator
flags of ``dv/run_tests.sh`` but the C++ compiled at ``-O0``, and all four
were killed (rows 23 and 25 by ``lbn_ingress_chk``).

After the receive pipeline moved the continuation parse of the deframer one
stage later, no line of ``lbn_deframer.sv`` holds the text of row 17. The row
is retired, and row 35 (data, ``lbn_link_tx.sv``) was drawn in its place with
``draw.sh --add 1 --kind data``.

Local completions are no longer held by posted ordering in the egress, so the
IDO hash of a local entry, on which row 30 sat, reached no output. The entry
now carries no RO or IDO marks, the hash function of ``lbn_egress.sv`` is
gone, and row 30 is retired. Row 36 (data, ``lbn_arbiter.sv``) was drawn in
its place with ``draw.sh --add 1 --kind data``, and ``dv/mutants/run.sh 36``
killed it with ``lbn_arbiter_tb``.

The local completion queue moved the lines of ``lbn_trk_host.sv``, so row 26
is placed on line 831 instead of 821, with all eight of its neighbours found.
Every other row sits where it sat on the landed sources. ``make mutants``
killed the 30 rows that are not retired, with every baseline passing.

Rows 37 to 44 were drawn for the new logic, 37 to 40 with
``draw.sh --add 4 --kind control --file rtl/lbn_egress_local.sv``, 41 with
``draw.sh --add 1 --kind data --file rtl/lbn_egress_local.sv`` and 42 to 44
with ``draw.sh --add 3 --kind control --file rtl/lbn_trk_host.sv --since
8d3fcdb``, the last landed commit before the queue. Only one data line of
``lbn_egress_local.sv`` has a change to offer (the turn of the take), so the
file gave one data row. The lines that set the live bit of a lookup response
assign sized constants alone (``1'b0``, ``1'b1``), for which ``mutate.py``
offers no change, so the tracker rows all fall on the three lines of the
follow mark of a completer abort.

``dv/mutants/run.sh`` killed rows 37 to 42 with both baselines passing. Rows
37, 39 and 40 are caught by ``lbn_egress_local_chk`` and rows 38 and 41 by the
alternation check of ``lbn_egress_local_tb``. Rows 43 and 44 survived
``lbn_cpl_tracker_tb`` and are killed by the case in the table below.

The five rows that survived the first run, row 32 and rows 43 and 44, with the
cases that now kill them, are kept below.

.. list-table:: Survivors
   :header-rows: 1

   * - Id
     - Line
     - Behaviour changed
     - Case that catches it
   * - 2
     - ``lbn_credit_mgr.sv`` 154
     - a host re-init sets the far header limit to all ones, so the channel
       has header credit before the far die sends an update
     - ``lbn_arbiter_tb``: pulse ``reinit`` for one host with a request at
       its head and no update. No grant may follow until an update with the
       new epoch arrives.
   * - 4
     - ``lbn_link_tx.sv`` 500
     - flits already in the pipe at a link reset are sent instead of dropped
     - ``lbn_link_tx_tb``: raise ``link_reset`` in the cycle after a launch.
       None of the flits launched before the reset may reach the lanes.
   * - 8
     - ``lbn_mgmt.sv`` 339
     - the reserved fields of a management response are sent as ones
     - ``lbn_regs_tb``: check that ``rsvd_hi``, ``rsvd_mid`` and ``rsvd_lo``
       are zero in every message taken from ``mg_pk_msg``, with a remote
       read in the stimulus.
   * - 32
     - ``lbn_credit_mgr.sv`` 208
     - a link reset sets every header credit count shown to the arbiter to
       all ones for one cycle, so a grant can spend credit the far die never
       gave
     - ``lbn_credit_mgr_tb``: in the cycle after ``link_reset``, every header
       and data count and ``cm_mg_credit_ok`` must be zero on both dies.
   * - 20
     - ``lbn_link_tx.sv`` 386
     - the count of flits not yet acknowledged becomes the sum of the two
       sequence numbers, so the coalescing NOP fires on a wrong count
     - ``lbn_link_tx_tb``: with ``cfg_ack_timer`` at 0, stop traffic after
       the last ACK has gone out. No NOP may be launched in the next 1,000
       cycles.
   * - 43
     - ``lbn_trk_host.sv`` 1062
     - a completer abort of a request that timed out while queued and was
       popped before its expire operation, or whose only completion came after
       its timeout, is marked to follow a far completion it never had
     - ``lbn_cpl_tracker_tb``: every completer abort must be marked to follow
       exactly when the model matched a completion of its request since the
       allocation, and the run must see aborts both ways.
   * - 44
     - ``lbn_trk_host.sv`` 1061
     - a completer abort of a request still queued at its timeout is marked
       to follow a far completion
     - ``lbn_cpl_tracker_tb``: the same check as row 43.
   * - 30
     - ``lbn_egress.sv`` 72
     - a local completion gets a different IDO hash from the deframer's P
       entries, so it can pass a posted write of the same ID
     - ``lbn_rx_tb`` killed it while local completions were ordered behind
       posted TLPs. The row is retired, because its line is gone.
