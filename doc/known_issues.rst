Known issues
============

Each line is a failing test, a missed target or a feature not yet built, with its reason.

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - ``make coverage``, ``make formal`` and ``make mutants`` are not CI targets yet
     - They join CI once every unit runs at the top level and is tested there.
