Implementation
==============

Polokwane-RX is implemented with the OpenROAD flow on the ASAP7 PDK at 333 MHz. One configuration (syn/config.mk) and one constraint file (syn/constraint.sdc) serve the whole block and every unit on its own. Synthesis reads the file list rtl/plk.f through the slang front end with SYNTHESIS defined, so every RAM wrapper above 4,096 bits is built from the platform's memory macros.

Constraints
-----------

=====================  ===============================================================
Item                   Value
=====================  ===============================================================
Clock                  clk, 3000 ps
Input delay            900 ps maximum, 150 ps minimum, on every input except clk and rst_n
Output delay           900 ps maximum, 150 ps minimum, on every output
rst_n port             False path
Setup corner           WC (slow NLDM libraries)
Second corner          BC (fast NLDM libraries)
=====================  ===============================================================

The rst_n port only clears the reset synchronizer (plk_rst_sync), whose release is on the clock, so the port has no timed path. When a unit is run on its own, its rst_n port stands for the synchronized reset and is left untimed in the same way.

===================  ====================  ========================================
Wrapper              Macro                 Used when the array exceeds 4,096 bits
===================  ====================  ========================================
plk_ram_sp           fakeram7_2048x39      1,024 words or more
plk_ram_sp           fakeram7_256x256      fewer words, wider than 64 bits
plk_ram_sp           fakeram7_256x32       fewer words, 64 bits or narrower
plk_ram_1r1w         fakeregfile_128x64    always
===================  ====================  ========================================

Constant tables and register pipelines written as arrays reach the flow's memory check as arrays of up to 45,056 bits (plk_pil_rec, plk_acq_twiddle_rom, plk_acq_chirp_rom, plk_pil_est, plk_cpi). They map to logic and flops, so SYNTH_MEMORY_MAX_BITS is raised to 65,536. You must still put every RAM above 4,096 bits behind a wrapper.

Running the flow
----------------

The flow is found through FLOW_HOME (default /opt/orfs/flow). Every target uses at most four cores (NUM_CORES) and writes under build/syn/.

=============================  ============================================================  ======================
Target                         Result                                                        Work area
=============================  ============================================================  ======================
make synth                     plk_top synthesized, floorplanned and timed                   build/syn/top/
make -C syn unit-<unit>        one unit (plk_<unit>) synthesized, floorplanned and timed     build/syn/<unit>/
make -C syn units              every unit in turn                                            build/syn/<unit>/
make -C syn pnr DESIGN=<top>   the whole flow to a routed layout, plk_in by default          build/syn/pnr-<top>/
=============================  ============================================================  ======================

Each timed run ends with syn/timing.tcl, which prints a summary and writes reports/asap7/<design>/base/timing_wc.txt and timing_wc.rpt. To time a copy of the RTL instead of rtl/, set PLK_RTL to its path.

Timing is taken after floorplan and before placement. The floorplan step has resized gates and removed buffers to repair setup, but nothing is placed, so wires add no delay, and no net has been buffered for fanout. Recovery checks on the asynchronous resets are left out for the same reason, because the reset nets are not buffered until placement. A positive slack here is therefore necessary but not sufficient, and you should expect high-fanout nets to lose slack after placement.

Results
-------

Every unit was run on its own with its default parameters (make -C syn unit-<unit>), all from one copy of rtl/ on top of commit 5db77fb. Slack is the worst setup slack at the WC corner after floorplan, in ps. Area is the total cell area in um^2.

=======  ===========  ======  =========  ==========  ===========
Unit     Std cells    Macros  Cell area  Macro area  Worst slack
=======  ===========  ======  =========  ==========  ===========
plk_in   21,550       0       2,830      0           +988
plk_chz  42,613       42      5,184      61,495      +776
plk_acq  192,911      42      24,358     11,798      +128
plk_ctx  87,803       4       10,618     1,124       +1,077
plk_rot  28,363       13      3,943      3,652       +1,448
plk_mf   36,977       16      4,957      4,494       +1,264
plk_tim  39,984       4       5,624      1,124       +1,492
plk_pil  88,825       33      14,846     9,270       +751
plk_cpi  96,001       271     10,432     76,123      -1,967
plk_llr  19,466       0       2,998      0           +1,298
plk_out  26,951       21      4,022      55,596      +1,738
plk_reg  72,490       0       8,704      0           +982
=======  ===========  ======  =========  ==========  ===========

The cell counts include the tie cells that the floorplan step inserts.

The whole block (make synth) passed the front end, coarse synthesis and the memory check. Technology mapping of the flat netlist had not finished after an hour, at about half a core, and the run was stopped, so there is no measured figure for plk_top. The sum of the unit runs is 753,934 standard cells and 446 macros, but that sum leaves out the paths between units.

Worst paths
-----------

The table gives the worst path of each unit. Ports are marked (port), and the 900 ps delay on an input port stands for the driving unit. The depth counts the cells after the launching register or port.

=======  ====================================  ==========================================  =====  ======
Unit     Start point                           End point                                   Depth  Slack
=======  ====================================  ==========================================  =====  ======
plk_in   reg_dc_shift[1] (port)                in_fifo_data[0][8]                          22     +988
plk_chz  acq_ring_frame[0] (port)              u_ring.chz_acq_age_s1[31]                   28     +776
plk_acq  chz_frame_newest[0] (port)            acq_next_grid[31]                           39     +128
plk_ctx  chz_frame_newest[0] (port)            g_ctx[30].ring_ok_q                         20     +1,077
plk_rot  u_pend macro rdata_out[6]             nco_wdata_s2[28]                            30     +1,448
plk_mf   g_lane[4].tap_rolloff                 prod_i[0][97]                               33     +1,264
plk_tim  u_state macro rdata_out[5]            u_farrow_q.w2_s2[16]                        29     +1,492
plk_pil  s1_tok[3]                             s2_v_next[46]                               41     +751
plk_cpi  i1_tok[4]                             u_buf macro waddr_in[6], all 264 rows       15     -1,967
plk_llr  tq[0][1292]                           u_mul_llr.part_hi_q[39]                     36     +1,298
plk_out  out_buf_rd_q[1]                       m_axis_tkeep[4] (port)                      8      +1,738
plk_reg  psel (port)                           reg_cnt_commit_q[29]                        18     +982
=======  ====================================  ==========================================  =====  ======

The only other unregistered path from an input to an output port is acq_ring_req to chz_acq_ring_gnt in plk_chz, with 4 cells and +1,134 ps.

Layout of plk_in
----------------

plk_in was taken through the whole flow with make -C syn pnr DESIGN=plk_in, from the same copy of the RTL. After global routing it meets setup and hold at both corners, as the table shows. The figures come from the flow's own global-route report, which times both corners with estimated wire parasitics.

==========================  ==================================
Item                        After global route
==========================  ==================================
Cell area                   2,902 um^2 at 41 % utilization
Worst setup slack, WC       +595 ps
Worst hold slack            +29.7 ps (WC)
Setup or hold violations    0
==========================  ==================================

The worst setup slack fell from +988 ps after floorplan to +462 ps after detailed placement, and repair brought it back to +595 ps. You should allow for a loss of about 500 ps before repair when you read the unit table above.

Detailed routing was stopped during its first repair iteration, after the initial pass had left 4,862 violations, so the router DRC count and the slack after routing are not yet known.

Open items
----------

The following misses stand against the 333 MHz target.

- plk_cpi fails by 1,967 ps. The symbol buffer (u_buf, a plk_ram_1r1w of 33,792 words) is built from 264 fakeregfile_128x64 macros. Its write address is computed from the token in the same cycle and then drives every macro, so one gate sees 1,320 fF. The write data (i1_tok[80], 267 loads) and the read address (buf_raddr[0], 264 loads) are direct flop outputs and pass with about +710 ps, but only because no wire is counted yet. A second path, from the context field i1_tok[48] to the per-context flag pl16[0], fails by 29 ps through a 64-way decode.
- plk_acq passes by only 128 ps. Its sweep start compares chz_frame_newest with acq_next_grid and adds ACQ_HOP in the same cycle, 39 cells deep. The plk_in layout lost about 500 ps between floorplan and placement, so this path is expected to fail once it is placed.
- plk_top has no timing figure, because make synth did not finish within the time that was available.
- Only plk_in has been taken into layout, and its detailed routing has not finished. No other unit has been checked for hold or at the BC corner.

The unit runs above read a copy of the RAM wrappers that took macro address bits above the width of a shallow wrapper's own port. The flow tied those bits to zero, so the netlists were correct. The wrappers now zero-extend such addresses, and make elab reads them with SYNTHESIS defined.
