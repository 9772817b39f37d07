Known issues
============

This list holds every test case that fails, every requirement figure that is
missed and every feature that is not built yet, each with its reason. A case
listed here is also named in ``dv/known_failures.txt``, so that ``make test``
reports it as a known failure instead of failing the run.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason and effect
   * - Flight top (``cpn_top_flight``), AXI4-Stream and APB4 adapters
     - Later work. ``make lint`` and ``make elab`` cover the ground build only.
   * - Repair loader and scrubber (``cpn_repair_loader``)
     - Later work. ``repair_ready`` rises two cycles after reset release, the
       boot status reads "no image", and the boot-load time of the
       requirements is not measured.
   * - Soft repair (``cpn_soft_repair``)
     - Later work, flight only. ECC events are captured per wrapper but not
       consumed.

Failing tests
-------------

None listed.

Missed figures
--------------

None listed.
