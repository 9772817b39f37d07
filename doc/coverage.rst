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
cheaper than a top-level build. The configurations that Verilator does not
build are listed, with the reason, in ``dv/coverage/unbuilt.txt`` and in the
report.

Exclusions
----------

Code that no input can reach is excluded in ``dv/coverage/exclusions.txt``,
one entry a line: a file under ``rtl/``, a line, a line range or a quoted
text that marks the lines, and the reason. An exclusion that matches no
coverage point, or that covers a point some run reached, fails the target.
Code that no test happens to reach is never excluded.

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
