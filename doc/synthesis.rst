Synthesis
=========

Each build of the slice is synthesized flat for the ASAP7 platform at its slow
corner (SS, 0.63 V, 100 C, RVT cells) against ``syn/rl_llc.sdc``. The
constraints set one clock ``clk_i`` of 3.0 ns (333 MHz) with 60 ps of
uncertainty, separate minimum and maximum delays on every port (100 ps and
900 ps), and a false path from ``rst_ni``, which is released by a synchronizer
outside the block. Every array of more than 4,096 bits is built from the
platform's fakeram and fakeregfile macros, because the design is read with
``RL_MACROS`` defined and the RAM wrappers then instantiate the macros.

Running synthesis
-----------------

Run both builds with::

   make synth

or one build with ``make synth-small`` or ``make synth-large``. A build takes
two to five minutes on a machine with 8 cores and needs about 2 GB of memory.
The results are written to ``build/synth/small`` and ``build/synth/large``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rl_llc_small.v``, ``rl_llc_large.v``
     - flat gate netlist
   * - ``results.rpt``, ``area.rpt``, ``cells.rpt``
     - cell and register counts, area, cell usage
   * - ``macros.rpt``
     - cell count and macro count by kind
   * - ``slack.rpt``, ``paths.rpt``, ``timing.rpt``
     - worst and total negative setup slack, the ten worst endpoints and their
       paths
   * - ``failing.rpt``
     - every endpoint with negative setup slack
   * - ``groups.rpt``, ``groups_full.rpt``
     - the failing endpoints grouped by start and end register, and the worst
       path of each group in full
   * - ``estimate.rpt``
     - the latest paths by the layout estimate
   * - ``synth.log``
     - the log of the run

The synthesis tool gives two setup figures. The layout estimate times the
netlist with a rough placement, wire loads, a clock tree and port buffers. The
static report times it with ideal clocks and wire loads by fan-out, before the
router repairs slew and load, and it names every failing endpoint. The step
fails if either figure is negative, if a constraint cannot be applied, or if a
report is missing. The reports are written in every case, so you can read the
failing paths. The commands and options of the tool are described in
``tools/README.rst``.

Set ``SYNTH_KEEP_UNITS`` to a list of module names to keep those modules as
levels of the netlist. The paths then show the units that they cross, as in
the table of worst paths below.

Results
-------

Both builds were synthesized whole from the RTL as it stood at the time of the
run. Neither needed to be split into units.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Slack, layout estimate (ps)
     - Worst slack, static report (ps)
     - Failing endpoints
   * - small
     - 293,133
     - 55,820
     - 299,917
     - 521
     - -176
     - -325
     - 961
   * - large
     - 395,893
     - 71,825
     - 1,031,914
     - 841
     - -15
     - -325
     - 1,528

The area includes the macros, which take 256,234 um2 of the small build and
972,552 um2 of the large one. The standard cells take about 44,000 um2 and
59,000 um2. Each build took about four minutes and 1.6 GB to 1.9 GB of memory
on a shared machine with 8 cores.

.. list-table:: Macros by kind
   :header-rows: 1

   * - Macro
     - Small
     - Large
   * - ``fakeram7_2048x39``
     - 0
     - 242
   * - ``fakeram_256x64``
     - 288
     - 0
   * - ``fakeram7_256x32``
     - 2
     - 0
   * - ``fakeregfile_128x64``
     - 180
     - 552
   * - ``fakeregfile_64x64``
     - 25
     - 35
   * - ``fakeregfile_32x46``
     - 26
     - 12

Worst paths
-----------

The failing endpoints fall into a few groups. The table gives the worst slack
of each group in the large build by the static report. The units that each
path crosses were read from a run of the large build with the units kept as
levels.

.. list-table::
   :header-rows: 1

   * - Start and end
     - Slack (ps)
     - Units crossed
   * - ``rl_tag_pipe`` ``p5_action`` and ``p5_mig`` to the read address and
       enable of the back-invalidation data buffers (``rl_binv_buf``
       ``u_beat0``, ``u_beat1``) and of the line buffers (``rl_home_lbuf``)
     - -325
     - P5 write bypass into the P4 filter compare (``rl_snoop_filter``), the
       filter victim pick (``rl_repl``), the active-tracker check of
       ``p4_victim_addr_o`` in ``rl_home``, the action decode
       (``rl_pipe_decode``), then ``lbuf_rd_en_o`` and ``lbuf_rd_id_o``
   * - ``rl_tag_pipe`` ``p5_action`` to ``rl_binv_buf`` ``state_q``,
       ``rl_home`` ``fwd_o``, ``wr_o``, ``read_to_memory`` and the output
       arbiter's ``priority_mask``
     - -207
     - the same P4 chain
   * - input ``dout_credit_i`` to output ``obs_o``
     - -279
     - ``rl_mesh_port``, then the issue arbiter of ``rl_home``, whose grant
       drives ``obs_o`` without a register
   * - input ``apb_req_i`` to ``rl_regs_cmdq`` ``budget_q``, ``entries`` and
       ``count``
     - -229
     - APB decode and the budget check in the access cycle
   * - tracker ``phase`` to tracker ``phase`` (``rl_home_tracker``)
     - -210
     - ``rl_home`` check arbiter, ``rl_binv_buf``, back to the trackers
   * - tracker ``phase`` to ``rl_home_resv`` ``pool_open``, ``under`` and
       ``unused_total``
     - -169
     - request pick of ``rl_home_queue``, then the reservation counts and
       their compare in the same cycle
   * - ``rl_data_array`` ``entry_valid_q`` to the write data of the data
       macros
     - -96
     - oldest-entry search of the write queue, data select, 16 banks
   * - ``rl_binv_buf`` ``issue_last_q`` and ``serve_last_q`` to ``state_q``
       and ``serve_index_q``
     - -88
     - inside ``rl_binv_buf``

The layout estimate misses the clock on one path only, from
``dout_credit_i`` to ``obs_o``, by 176 ps in the small build and 15 ps in the
large one. Its latest register paths (P4 to the line buffers, and the
reservation state of ``rl_home_resv``) meet the clock by 57 ps to 130 ps.

The design review (``design_review.rst``) lists the depth of P4 as close to the
clock, and this run confirms it. The P4 group is the worst in both builds.
It meets 3.0 ns only if the line-buffer and back-invalidation-buffer reads no
longer wait for the P4 action decode, and if the victim's active-tracker check
is made for every way in parallel with the pick rather than after it.

What was run
------------

Synthesis of both builds at the slow corner was run, at the default effort.
One earlier run of the small build at the higher effort left the static
report at -405 ps, so effort alone does not close the clock. Synthesis times
setup at one corner only. Hold, the fast corner, the layout, and the
equivalence check of the netlist against the RTL were not run. The small
build's netlist has about 290,000 cells, and its layout was not attempted.
The layout settings are in ``syn/config.mk``, which reads the netlist from
``build/synth/BUILD`` (``RL_BUILD``, small by default). They were checked only
by printing the flow's variables. Both slack figures are estimates before
placement. They disagreed by up to 0.85 ns on one netlist, and the static
figure moved by several hundred picoseconds between RTL revisions made within
the same hour, so only a routed layout settles whether a path meets the clock.
