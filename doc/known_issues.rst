Known issues
============

The subsystem is not complete. Work may land with the items below, but a
release has every feature built and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Reason
   * - Top level (``msw_top``) and core wrapper (``msw_core``)
     - The units they connect are not all in place yet.
   * - DMA engine (``msw_dma``)
     - The RTL is being written.
   * - Job scheduler (``msw_sched``)
     - Validation and allocation exist, the job table is being written.
   * - Processing element, lane array and pass controller
     - The RTL is being written.
   * - Traceback store and walker
     - The pointer code is chosen by measurement before the RTL.
   * - Ring stop (``msw_ring_stop``)
     - The link protocol is model-checked before its RTL is written.
   * - Top-level testbench and the four performance targets
     - The bench needs the top level.
   * - ``make coverage`` and ``make formal``
     - They run once every unit works at the top level.
   * - Place and route of the units and timing of the full build
     - They need complete RTL.

Failing tests
-------------

None are listed yet.

Missed targets
--------------

None are measured yet.
