Coverage
========

Line and branch coverage of the RTL is taken from every Verilator run of
``make test``: the unit testbenches and the top-level testbenches of the
configurations that Verilator builds (``CFG_SEL`` 0 and 8). Every one of these
builds is compiled with ``--coverage-line --coverage-user``
(``COVERAGE_VERILATOR_FLAGS`` in ``dv/coverage/coverage.mk``), so no
configuration is built a second time for coverage. The unit testbenches turn
coverage off for their own code (``/* verilator coverage_off */`` after the
title), because only ``rtl/`` is counted and their points made up most of
the points of the larger unit builds. Every run writes its own
data file to ``build/coverage/data``, named after its make target, build,
test and seed (for example ``test-top.cfg0.smoke.1.dat``).

``make coverage`` runs after ``make test``. It takes its figures from the
standard tools:

#. ``verilator_coverage --write`` merges the data file of every run with the
   points of the configurations that run only in the simulator (see
   `Parameter ends`_). The copies of each source point are folded into one
   (see `Coverage measure`_), and ``verilator_coverage --write-info`` writes
   the result as an lcov tracefile.
#. ``lcov`` (version 2) keeps the files under ``rtl/``, applies the
   exclusions and gives the summary, the table per file and the summary of
   each build.
#. ``dv/coverage/coverage_check.py`` does what these tools do not do. It
   checks that every expected data file is present, writes the points of a
   converted configuration and folds the copies of a point, counts the hits
   of the test plan's cover points in the merged data, and compares lcov's
   summary lines with the targets.

The report is written to ``build/coverage/report.txt``, and the lcov
tracefiles stay in ``build/coverage`` (``counted.info`` with the exclusions,
``rtl.info`` without them), so you can also open them with ``genhtml``. You
can run ``make coverage`` again without running the tests, as long as the
data files of the last ``make test`` are still there.

Coverage measure
----------------

The figures count the files under ``rtl/`` only, as lcov counts them from the
tracefile that ``verilator_coverage`` writes. Verilator keys each point by its
module variant (one for each set of parameters) and hierarchy as well as by
its source position, and ``verilator_coverage --write-info`` writes a branch
record for every key on a line that two keys reach. Merged over many builds,
nearly every line would then hold branch records that are copies of one
statement. ``coverage_check.py fold`` therefore drops the module variant and
the hierarchy from every point of the merged data, and the tracefile is
written from that, so each source point is counted once, with the hits of
all its copies.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - What is counted
   * - Lines
     - Every source line that a line or branch point of Verilator starts on
       or spans (an lcov ``DA`` record). A line is hit when one of the
       points that reach it was hit.
   * - Branches
     - Every point that reaches a line that two or more points reach (an
       lcov ``BRDA`` record, named after the point's comment). These are the
       arms of an ``if`` and ``else`` pair, whose points both start on the
       line of the ``if``, the arms of ``?:``, the two arms of an ``if``
       without ``else``, and the statement blocks that share a line such as
       the header of a generate loop. A ``case`` item, and an ``else if``
       arm, usually stand alone on their line, so they are counted as lines
       and not as branches.

Verilator places the cover properties among the user points, which sit in
the bind files under ``dv/tb/bind`` and not in ``rtl/``, so they are not in
the line figures. Expression coverage (``--coverage-expr``) and toggle
coverage are not used.

The packages (``cpn_pkg`` and ``cpn_rs_pkg``) are not counted. Verilator
inlines a package function into the modules that call it without a point of
its own, and keeps a separate copy with points only in some builds that
never call it, so its count says nothing about the tests.

Parameter ends
--------------

A generate branch exists only in the builds whose parameters select it. To
count such code even where Verilator runs no test of it, ``make coverage``
converts each top-level configuration that runs only in the simulator
(``TOP_SIM_CFGS``) with Verilator, without compiling the C++, reads the
coverage points from the generated C++ and writes them as a data file with
zero counts (``build/coverage/points/cfgN.dat``). These files are merged with
the data of the runs, so code that exists only in those configurations
counts as missed unless a unit testbench reaches it. The unit testbenches are
built at the parameter ends where this is cheaper than a top-level build.
The configurations that Verilator does not build are listed, with the
reason, in ``dv/coverage/unbuilt.txt`` and in the report.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter end
     - Verilator builds that reach it
   * - 1 and 64 nodes
     - ``test-scan-net`` builds ``n1_b32`` and ``n64_b32``
   * - 8- and 16-bit bus
     - ``test-scan-net`` builds ``n3_b8`` and ``n2_b16``, ``test-scan-host``
       builds ``b8`` and ``b16``
   * - Column mux 4 and 16, 0 and 2 spare rows, 1 and 4 spare columns, 8-
       and 144-bit words, 64 and 16,384 words
     - The default configuration, which holds a 64 x 8-bit macro with column
       mux 4, one spare column and no spare row, and a 16,384 x 144-bit macro
       with column mux 16, four spare columns and two spare rows: the
       top-level builds of ``CFG_SEL`` 0 and 8, ``test-mem`` (``tb_mem``) and
       ``test-mbist``
   * - 3-level soft-repair event tree
     - ``test-soft-repair`` at 512 macros
   * - 512 macros (repair bus tree, OTP image RAM in RAM macros)
     - ``test-loader`` at 512 macros, ground and flight

Exclusions
----------

Code that no input can reach is excluded in ``dv/coverage/exclusions.lcovrc``,
an lcov configuration file that ``make coverage`` adds to the settings of
``dv/coverage/lcovrc``. Each exclusion has its file and its reason in a
comment above it. Code that no test happens to reach is never excluded.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - lcov setting
     - Excludes
   * - ``omit_lines``
     - The lines that match the pattern, with their branches. Used for the
       ``default`` of a case whose other items take every value the selector
       can hold.
   * - ``lcov_excl_start`` and ``lcov_excl_stop``
     - Every line from the header of a listed function or property to its
       ``endfunction`` or ``endproperty``. Used for the functions that only
       set a localparam or a generate bound, which run during elaboration
       and never in simulation, and for the declaration of a named property,
       which holds no statement.
   * - ``lcov_excl_br_line``
     - The branches of the matching lines. The line itself stays counted.
       Used for the checks that skip an assertion on unknown values, whose
       skipping arm a two-state simulator never takes.

lcov applies a pattern to every file under ``rtl/``, not to one file, so
each pattern holds enough text to match only the file named above it. lcov
fails on a line pattern that matches no line. The start and end markers of
the functions and the property are not checked for use, and every
``endfunction`` or ``endproperty`` outside a listed one is reported as an end
marker without its start, which the file tells lcov to ignore. A stale name
therefore leaves that code counted, which lowers the figures and never raises
them.

``make coverage`` also fails when an exclusion covers a line that a run
reached. It compares the lines hit in the summary without the exclusions
(``rtl.info``) with those hit in the summary with them (``counted.info``),
which must be equal. The skipping arms of the unknown-value checks cannot be
checked this way, because lcov excludes both arms of those decisions, one of
which always runs.

Cover points
------------

The cover points are listed in the test plan, each as a ``cp_<name>`` cover
property or covergroup bin. ``get_coverage()`` reads 0 in Verilator, so
``coverage_check.py`` takes the hit count of each point from the user points
of the merged data (``build/coverage/all.dat``), whose comment carries the
cover property's name. While ``dv/coverage/known_unhit.txt`` exists, each
point that it lists with its reason is reported as a known miss. A listed
point that is hit fails, so that the list is emptied as the points are
reached.

Failures
--------

``make coverage`` fails when:

* the lines or the branches in lcov's summary are below 90%, or the summary
  has no line or branch figure,
* a data file that a test run must leave is missing or has no coverage
  header, or ``verilator_coverage`` cannot read it,
* a line pattern of the exclusions matches nothing, or an exclusion covers a
  line that a run reached,
* a cover point of the test plan is missing from the data, or was never hit
  and is not listed as a known miss, or is listed as a known miss and was
  hit,
* a file under ``rtl/`` that holds an ``always`` block has no point in any
  build,
* the test plan lists no cover point, or the list of configurations not
  built is missing.

Figures of the two methods
--------------------------

Until the figures came from lcov, a script of the project computed them
from Verilator's data files itself, with the same exclusions. Both were run
once on the same 258 data files of one ``make test`` and the same points of
the converted configurations.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Method
     - Lines
     - Branches
     - Lines excluded
   * - Project script (before)
     - 99.8% (4,055 of 4,062)
     - 98.9% (2,048 of 2,070)
     - 83
   * - lcov, ``make coverage``
     - 99.9% (4,057 of 4,062)
     - 98.9% (1,945 of 1,967)
     - 83

The two methods count the same 4,062 lines. lcov counts two more of them as
hit, the ``if`` lines of ``cpn_fifo.sv`` (line 42) and ``cpn_framer.sv``
(line 486), because the point of the ``else`` arm, which runs, starts on the
line of the ``if``. The script counted only the lines that a point spans.

The branches differ in what is counted, and both miss the same 22 arms. The
script counted every arm of a decision, so every ``case`` item and every
``else if`` arm, wherever it stood. lcov counts the points on the lines that
two or more points reach (663 ``if``, 616 ``else``, 168 pairs of ``?:``
arms, 311 statement blocks that share a line, 21 ``case`` items and 20
``else if`` arms), so it leaves out the items that stand alone on their
line and adds the blocks that share one.

Without the folding of module variants and hierarchies, lcov counted 15,893
branch records on the 38 data files of ``test-loader``, ``test-scan-net``,
``test-soft-repair`` and ``test-pkt``, where the folded data give 1,158, and
each zero-count point of the converted configurations would have added a
missed branch record. No point exists only in the converted configurations
on this data set, so every line that they hold is also reached by a
Verilator build.

On the full data set, ``make coverage`` took 5.2 CPU minutes from a build
folder without the converted points (4 min 55 s user and 14 s system, on the
shared 8-core machine while other builds ran), of which the conversion of the ten
configurations took about 4.1 and the merge, the summaries and the checks
1.1. The former script took 0.4 CPU minutes for that part on the same data.

