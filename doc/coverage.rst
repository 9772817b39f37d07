Coverage
========

Line and branch coverage of the RTL is taken from every Verilator run of
``make test``: the unit testbenches and the top-level testbenches of the
configurations that Verilator builds (``CFG_SEL`` 0 and 8). Every one of these
builds is compiled with ``--coverage-line --coverage-user``
(``COVERAGE_VERILATOR_FLAGS`` in ``dv/coverage/coverage.mk``), so no
configuration is built a second time for coverage. Every run writes its own
data file to ``build/coverage/data``, named after its make target, build,
test and seed (for example ``test-top.cfg0.smoke.1.dat``).

``make coverage`` runs after ``make test``. It merges the data files with
``verilator_coverage``, build by build and then in total, and writes
``build/coverage/report.txt``. You can run it again without running the
tests, as long as the data files of the last ``make test`` are still there.

Coverage measure
----------------

The figures count lines and branches of the files under ``rtl/`` only.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - What is counted
   * - Lines
     - Every source line that a line or branch point of Verilator spans. A
       line is hit when one of the points that span it was reached.
   * - Branches
     - Every arm of a decision: the taken and the not-taken arm of an
       ``if`` (an ``if`` without ``else`` has an empty ``else`` arm), each
       arm of an ``if`` and ``else if`` chain, each ``case`` item including
       ``default``, and both arms of ``?:``. A branch is hit when its arm ran.

Files that hold a package are not counted. Verilator inlines a package
function into the modules that call it without a point of its own, and keeps
a separate copy with points only in some builds that never call it, so its
count says nothing about the tests. The report lists the points left out.

Verilator 5.052 places the arms of decisions among its line points (type
``line`` with the comment ``if``, ``else``, ``elsif`` or ``case``) and among
its branch points (type ``branch``), and the report takes both. Expression
coverage (``--coverage-expr``) and toggle coverage are not used. The lcov
file that ``verilator_coverage --write-info`` writes mixes block and
expression points into its branch records, so the report reads the data
files themselves.

Parameter ends
--------------

A generate branch exists only in the builds whose parameters select it. To
count such code even where Verilator runs no test of it, ``make coverage``
converts each top-level configuration that runs only in the simulator
(``TOP_SIM_CFGS``) with Verilator, without compiling the C++, and adds its
coverage points with a count of zero. Code that exists only in those
configurations therefore counts as missed unless a unit testbench reaches
it. The unit testbenches are built at the parameter ends where this is
cheaper than a top-level build. The report gives the number of points that
exist only in the converted configurations, and the configurations that
Verilator does not build are listed, with the reason, in
``dv/coverage/unbuilt.txt`` and in the report.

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

Code that no input can reach is excluded in ``dv/coverage/exclusions.txt``,
one entry a line: a file under ``rtl/``, the code, and the reason. The code
is given in one of these forms:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Form
     - Excludes
   * - ``120`` or ``120-124``
     - The points and lines of the line or line range
   * - ``"default: state <= IDLE;"``
     - The points and lines of every line that holds the text
   * - ``"if (!$isunknown(":else``
     - Only the named arm (``if``, ``else``, ``elsif``, ``case``,
       ``cond_then``, ``cond_else``) of the decisions on those lines
   * - ``function:NAME``
     - The whole function, from its header to ``endfunction``

The excluded code is of three kinds: functions that only set a localparam or
a generate bound, which run during elaboration and never in simulation, the
``default`` of a case whose other items take every value the selector can
hold, the arm that skips an assertion on unknown values, which a two-state
simulator never takes, and the declaration of a named property, which holds
no statement. An exclusion that matches no coverage
point, or that covers a point some run reached, fails the target. Code that
no test happens to reach is never excluded.

Cover points
------------

The cover points are listed in the test plan, each as a ``cp_<name>`` cover
property or covergroup bin. ``get_coverage()`` reads 0 in Verilator, so the
report takes the hit count of each point from the merged data by its label.
A point that no test reaches yet is listed in
``dv/coverage/known_unhit.txt`` with its reason and reported as a known miss.

Failures
--------

``make coverage`` fails when:

* the lines or the branches in total are below 90%,
* a data file that a test run must leave is missing or cannot be read,
* the test plan, the exclusion file or the list of configurations not built
  is missing, or one of their lines cannot be parsed,
* an exclusion matches nothing or covers code that was reached,
* a cover point of the test plan is missing from the data or was never hit,
  and is not listed as a known miss.
