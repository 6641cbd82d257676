Detailed routing memory
=======================

The detailed router of the 1-lane layout needs more memory in its first iteration than the 24 GB of the build machine. ``syn/kao_route_probe.sh`` runs that router on the result of global routing with a chosen thread count and records its resident memory as it progresses, so that you can see how memory grows with thread count and progress before you start a full layout.

Running the probe
-----------------

You give the thread count and the folder that holds ``5_1_grt.odb`` and ``5_1_grt.sdc``::

   syn/kao_route_probe.sh 2 build/flow/results/asap7/kao_top_l1/base

The script copies both files into ``build/route_probe/threads<N>`` and runs ``syn/kao_route_probe.tcl`` through the ``run`` target of the flow, with ``KAO_LANES=1`` and the project's ``syn/config.mk``. That script sets the thread count with ``set_thread_count`` and then sources the flow's own ``detail_route.tcl``, so the design is loaded and routed exactly as in ``make pnr PNR_SCOPE=top``. Every 15 s the script logs VmRSS and VmSwap of the router, the memory available on the machine and the CPU time of the router, next to the router's progress lines, in ``probe.log``. It ends with a summary of the 10 % steps of the first iteration that were reached.

The router is stopped by its process id when one of the limits below is reached. The script waits before it starts until the machine has 8 GB available (``PROBE_START_AVAILABLE_MB``).

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Variable
     - Default
     - Function
   * - ``PROBE_MINUTES``
     - 25
     - Run time after which the router is stopped
   * - ``PROBE_RSS_LIMIT_MB``
     - 7000
     - Resident memory of the router at which it is stopped
   * - ``PROBE_STOP_AVAILABLE_MB``
     - 5000
     - Available memory of the machine below which the router is stopped
   * - ``PROBE_PIN_ACCESS``
     - ``reuse``
     - ``reuse`` adds ``-no_pin_access`` to the router arguments of the flow, ``run`` keeps them unchanged
   * - ``PROBE_TAG``
     - empty
     - Suffix of the run folder, for runs that differ only in their environment

Note that the default ``reuse`` differs from the flow. The flow runs pin access twice, once in global routing, which stores the access points in ``5_1_grt.odb``, and again at the start of detailed routing. On this design the second pass takes 11 min 48 s with 4 threads (44 min 53 s of CPU time), so with 1 or 2 threads a probe with ``run`` would spend its whole time limit in pin access. With ``reuse`` the router reads the same design as in the flow, because the region query sizes, guide counts and track assignment wire counts in its log are identical to those of the flow's run. Whether the routed result is identical with and without the second pin access was not checked, because no run was routed to the end.

Results
-------

The probe ran on ``5_1_grt.odb`` of the 1-lane layout whose detailed routing was stopped at 60 % of the first iteration (the layout of commit ae0b0a8 with the fixed power grid), with ``PROBE_MINUTES=20`` and the other defaults. The runs were made one at a time, after the full-size synthesis had ended, on a machine shared with other jobs. The 4-thread figures come from the log of the flow's own detailed routing of the same file. Routing time is counted from the start of the first iteration.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - 1 thread
     - 2 threads
     - 4 threads (flow)
   * - Pin access
     - not run
     - not run
     - 11 min 48 s
   * - Track assignment
     - 2 min 07 s
     - 48 s
     - 41 s
   * - Memory at the start of routing
     - 2,548 MB
     - 2,548 MB
     - 2,530 MB (router figure)
   * - Stopped after routing for
     - 13 min 01 s
     - 6 min 23 s
     - 35 min 26 s (60 %)
   * - Memory when stopped
     - 7,002 MB
     - 7,061 MB
     - 20,027 MB (router figure)
   * - CPU time of routing when stopped
     - about 765 s
     - about 730 s
     - not recorded
   * - Reason for the stop
     - 7 GB limit
     - 7 GB limit
     - stopped before the end
   * - Swap used
     - 0
     - 0
     - not recorded

Neither probe reached the first 10 % step, because both passed 7 GB before it. The resident memory over routing time was as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25

   * - Routing time
     - 1 thread
     - 2 threads
   * - 0 min
     - 2,548 MB
     - 2,710 MB
   * - 1 min
     - 2,548 MB
     - 3,240 MB
   * - 2 min
     - 2,702 MB
     - 4,070 MB
   * - 3 min
     - 3,029 MB
     - 4,891 MB
   * - 4 min
     - 3,472 MB
     - 5,572 MB
   * - 5 min
     - 3,843 MB
     - 6,291 MB
   * - 6 min
     - 4,302 MB
     - 6,857 MB
   * - 8 min
     - 5,124 MB
     -
   * - 10 min
     - 5,922 MB
     -
   * - 12 min
     - 6,677 MB
     -

The flow's 4-thread run reported the following steps of its first iteration (elapsed time of the step and the router's own memory figure).

.. list-table::
   :header-rows: 1
   :widths: 20 25 25 30

   * - Step
     - Routing time
     - Time of the step
     - Memory
   * - 10 %
     - 3 min 22 s
     - 3 min 22 s
     - 7,943 MB
   * - 20 %
     - 9 min 12 s
     - 5 min 50 s
     - 15,789 MB
   * - 30 %
     - 11 min 41 s
     - 2 min 29 s
     - 17,835 MB
   * - 40 %
     - 21 min 01 s
     - 9 min 20 s
     - 18,032 MB
   * - 50 %
     - 28 min 24 s
     - 7 min 23 s
     - 20,090 MB
   * - 60 %
     - 35 min 26 s
     - 7 min 02 s
     - 20,027 MB

Memory follows the routing work that has been done, not the thread count. The 1 and 2 thread runs held 7.0 and 7.1 GB after about 765 and 730 s of routing CPU time, and 2 threads reached 7 GB in 49 % of the time that 1 thread took. The 4-thread run held 7.9 GB at 10 % after 3 min 22 s, which is about 770 s of CPU time if its threads were as busy as in pin access (3.8 of 4). Fewer threads therefore stretch the same growth over a longer time. In the router's public source, every worker of a batch keeps its results until the whole batch is ended, and the workers of the first iteration are processed in the four groups of a 2 x 2 checkerboard, each in batches of a fixed size. This matches the 4-thread log, in which the violation count changes only between 20 % and 30 % and between 50 % and 60 %, and in which memory rises steeply in the first quarter and little after it.

Estimate for the first iteration
--------------------------------

The estimate assumes that memory at a given progress is the same at every thread count, as the first 7 GB show, and that 1 and 2 threads route 3.9 and 1.9 times slower than 4 threads. These are the times of the 1 and 2 thread runs to 7 GB divided by the 4-thread time to 10 % (7.9 GB), so they are lower bounds. The 4-thread run time is its 60 % time extended at the pace of its last three steps or of all six.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Threads
     - Peak resident memory
     - Run time of the first iteration
   * - 1
     - 19 to 22 GB
     - 230 to 260 min
   * - 2
     - 20 to 22 GB
     - 110 to 130 min
   * - 4
     - 20 to 22 GB
     - 60 to 70 min

The peak is the least certain figure. It is measured only up to 60 % of the iteration and only at 4 threads, and the 1 and 2 thread figures rest on the first 7 GB, which is about 10 % of the iteration. A single thread may save up to about 1 GB (one routing grid and allocator space in place of several), which the probes could not resolve. The run times carry about 20 % of uncertainty, because the time per 10 % varied from 2.5 to 9.3 min at 4 threads and another job shared the machine. No thread count brings the first iteration of this design below the 24 GB of the machine with room for another job, so you should choose the thread count for run time and give the router swap space or a larger machine.

Settings that lower memory
--------------------------

The options of ``detailed_route`` (``help detailed_route``) and the route-stage variables of the flow (``DETAILED_ROUTE_ARGS``, ``DETAILED_ROUTE_END_ITERATION``, ``MIN_ROUTING_LAYER``, ``MAX_ROUTING_LAYER``, ``ROUTING_LAYER_ADJUSTMENT``, ``OR_SEED``, ``OR_K``, ``DISABLE_VIA_GEN``, ``REPAIR_PDN_VIA_LAYER``, ``SKIP_ANTENNA_REPAIR_POST_DRT``, ``MAX_REPAIR_ANTENNAS_ITER_DRT`` and the pre and post hooks) contain no setting that limits memory. No option sets the batch size or the clip size of the router. The layer and iteration settings change the result and were not considered. ``-distributed`` moves the routing of the workers to other hosts and needs a cluster, so it was not tried. ``-no_pin_access`` saves the second pin access (about 12 min at 4 threads) but no memory, because pin access peaks at 1.25 GB. Allocator settings such as ``MALLOC_ARENA_MAX`` were not tried. The 1-thread run allocates from one arena and grew at about the same rate per CPU second as the 2-thread run, so such a setting is not expected to remove more than a small part of the memory.
