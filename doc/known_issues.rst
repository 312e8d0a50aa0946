Known issues
============

Each line names a test that fails, a target that is missed or a feature that
is not built yet, with its reason. Work may land with these open, but a
release has all its features and no known data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
