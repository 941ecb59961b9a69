Implementation
==============

Polokwane-RX is implemented with the OpenROAD flow on the ASAP7 PDK at 333 MHz. One configuration (syn/config.mk) and one constraint file (syn/constraint.sdc) serve the whole block and every unit on its own. Synthesis reads the file list rtl/plk.f through the slang front end with SYNTHESIS defined, so every RAM wrapper above 4,096 bits is built from the platform's memory macros.

The whole block is synthesized bottom-up. Technology mapping of the flat netlist of plk_top does not finish in an hour, so each of the twelve units is mapped on its own with its default parameters, plk_top is mapped around the units as black boxes, and the thirteen netlists are joined and handed to the flow in place of its own synthesis. The joined netlist is then floorplanned and timed as one block. Because each unit is mapped alone, no logic is optimized across a unit boundary.

Constraints
-----------

=====================  ===============================================================
Item                   Value
=====================  ===============================================================
Clock                  clk, 3000 ps
Input delay            900 ps maximum, 150 ps minimum, on every input except clk and rst_n
Output delay           900 ps maximum, 150 ps minimum, on every output
Port delay reference   clock pin of one register of the design
rst_n port             False path
Setup corner           WC (slow NLDM libraries)
Second corner          BC (fast NLDM libraries)
=====================  ===============================================================

Port delays are measured from the clock at a register of the design (the first that all_registers returns), not from the clk port. A unit laid out alone builds a clock tree of its own, up to 600 ps deep at the BC corner, whereas the unit that drives or receives its ports in the block shares the same tree. Measured from the clk port, the inputs of plk_out missed hold by up to 420 ps at the BC corner after its clock tree was built. Before the clock tree is built the register's clock arrives at zero, so the floorplan timing of make synth is unchanged.

The rst_n port of plk_top only clears the reset synchronizer (plk_rst_sync), whose release is on the clock, so that port has no timed path. When a unit is run on its own, its rst_n port stands for the synchronized reset. It is cut until placement has buffered its net, and in a layout job syn/cts_hooks.tcl then gives it the input delays of a data port (900 ps maximum and 150 ps minimum from a register's clock), which stand for the synchronizer's clock-to-output and the block's reset tree down to the unit. Clock tree repair and sign-off therefore see the recovery and removal checks of every flip-flop that the reset clears. In plk_top the synchronized reset drives about 100,000 loads and is buffered only at placement. make synth therefore sets PLK_PREPLACE, under which constraint.sdc also cuts the paths launched by the synchronizer, and syn/timing.tcl counts the data pins that those paths reach (reset_data_endpoints).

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

The flow is found through FLOW_HOME (default /opt/orfs/flow). Each flow step uses NUM_CORES cores (default 2), and make synth maps SYNTH_JOBS units at once (default 2). Work areas are under BUILD, which is build/ for a target run from the top Makefile and build/syn/ for one run with make -C syn.

=======================  ===============================================================  ====================
Target                   Result                                                           Work area
=======================  ===============================================================  ====================
make synth               every unit mapped, plk_top joined, floorplanned and timed        <unit>/, glue/, top/
make -C syn netlists     every unit and the plk_top glue mapped                           <unit>/, glue/
make -C syn unit-<unit>  one unit (plk_<unit>) synthesized, floorplanned and timed        <unit>/
make -C syn units        every unit in turn                                               <unit>/
make pnr                 every layout job in turn, then the results table                 pnr-<job>/
make -C syn pnr-<job>    one layout job, for example pnr-plk_ctx-fast                     pnr-<job>/
make -C syn pnr-report   the results table from the reports already there                 pnr-<job>/
make gl-netlist          every unit and the plk_top glue mapped with the fast parameters  fast/
=======================  ===============================================================  ====================

make synth and make -C syn unit-<unit> share the unit work areas when they run under the same BUILD, so a unit that is already mapped is not mapped again unless its sources are newer than its netlist. To synthesize a copy of the RTL instead of rtl/, set PLK_RTL to its path, and to take one unit from another copy, set PLK_RTL_<unit> (for example PLK_RTL_ctx). Each timed run ends with syn/timing.tcl, which writes reports/asap7/<design>/base/timing_wc.txt and timing_wc.rpt. For plk_top the summary also gives the worst slack of every unit's endpoints and the worst path between each pair of units.

Timing is taken after floorplan and before placement. The floorplan step repairs setup by resizing gates and removing buffers, but nothing is placed, so wires add no delay, and no net has been buffered for fanout. Recovery checks on the asynchronous resets are left out for the same reason. An earlier layout of plk_in lost about 500 ps between floorplan and placement, so a path with less than 400 ps of slack after floorplan is counted as failing.

On the joined block the floorplan step skips the flow's dead-logic pass (syn/floorplan_pre.tcl). Its run time grows with the square of a net's fanout, and it did not finish on the reset net of plk_top in 13 minutes. Each unit was already cleaned at its own synthesis.

Results
-------

The figures below come from make synth on copies of rtl/ at commit fb12663, except plk_acq and plk_pil, whose sources are the same at bcf1a67 and were mapped from that copy. Cells are standard cells after floorplan, including the tie cells that the floorplan step inserts. Slack is the worst setup slack at the WC corner after floorplan, in ps, and area is in um^2. The machine was shared with seven other flows and simulations while the units were mapped, so their mapping times are given as CPU time.

=====================  ==========================================
Item                   plk_top
=====================  ==========================================
Standard cells         680,210
Flip-flops             97,294
Macros                 235
Cell area              92,769 um^2
Macro area             271,012 um^2
Worst setup slack      +673 ps (inside plk_acq)
Unit mapping           3,685 s of CPU time, 1,226 s of it plk_acq
Join                   44 s
Floorplan              3 min 24 s, 3.4 GB
Timing script          3 min 49 s
=====================  ==========================================

=======  ===========  ======  ======  =========  ============  ===========
Unit     Std cells    Flops   Macros  Cell area  Mapping time  Worst slack
=======  ===========  ======  ======  =========  ============  ===========
plk_in   10,468       1,461   0       1,353      41 s          +1,725
plk_chz  46,716       4,422   74      5,468      176 s         +1,107
plk_acq  208,402      20,895  45      26,277     1,226 s       +673
plk_ctx  59,454       6,407   4       7,501      257 s         +1,940
plk_rot  27,856       4,305   13      3,897      110 s         +1,421
plk_mf   36,016       3,295   16      4,597      243 s         +1,310
plk_tim  39,591       5,706   4       5,576      238 s         +1,359
plk_pil  89,911       21,864  33      15,373     720 s         +713
plk_cpi  49,735       10,756  25      7,628      345 s         +1,234
plk_llr  19,570       4,060   0       3,082      95 s          +1,483
plk_out  26,909       5,798   21      4,005      110 s         +1,851
plk_reg  65,574       8,325   0       8,010      124 s         +1,273
=======  ===========  ======  ======  =========  ============  ===========

A unit's slack is that of the worst path ending in the unit, wherever it starts. plk_top itself holds only the reset synchronizer. No endpoint has less than 400 ps of slack. The floorplan step found no setup violation to repair, so the slacks equal those of the joined netlist before floorplan. With two mapping jobs, the run is bounded by plk_acq, about 20 minutes of CPU time.

The three worst paths are inside plk_acq (u_cand.ch to u_cand.row, 21 cells, +673 ps) and plk_pil (s4_zai to s5_z_qi and s5_z_iq, 47 and 48 cells, +713 and +731 ps).

A later run of make synth on a copy at commit 3452208 took in the reworked plk_acq and plk_pil. It gave 671,102 standard cells with the worst setup slack of +609 ps, inside plk_acq (u_cand.ch to the candidate compares). plk_acq came to 217,128 cells and plk_pil to 72,077 cells with +728 ps, the other units were unchanged, and no data pin was fed by the synchronized reset.

The latest run of make synth, at commit cb364be with SYNTH_JOBS=2, took 19 minutes on 2 cores and 3.5 GB at its peak, every unit mapped in the run. It gave 710,499 standard cells with the worst setup slack of +665.3 ps, inside plk_pil (s4_h1i to s5_m_iq, 49 cells). The worst slack of each unit is +785.6 ps in plk_acq (238,594 cells), +665.3 ps in plk_pil (80,274 cells), +1,107.3 ps in plk_chz, +1,234.3 ps in plk_cpi, +1,272.9 ps in plk_reg, +1,310.4 ps in plk_mf, +1,359.1 ps in plk_tim, +1,420.9 ps in plk_rot, +1,599.3 ps in plk_llr, +1,785.4 ps in plk_in, +1,851.3 ps in plk_out and +1,946.8 ps in plk_ctx. No endpoint has less than 400 ps of slack. The worst path between two units runs from plk_acq to plk_chz (u_reader.req_count to u_ring.chz_acq_age_s1, 30 cells, +1,495.2 ps), and every pair of units not listed in the run's summary meets with more than +2,338 ps. The only data pin fed by the synchronized reset is the synchronizer's own second stage.

Register groups
---------------

The largest register groups of each unit are counted by flip-flop from the mapped netlist. Generate-loop copies count as one group.

=======  ===================================================================================================
Unit     Largest register groups (flip-flops)
=======  ===================================================================================================
plk_in   in_fifo_data (1,024), in_frame_time (128), in_beat_time_s1 (64), in_run_time_q (64)
plk_chz  u_fft.chz_fft_x_q (1,024), u_pfb.chz_branch_q (1,024), u_ring token stages (3 x 205)
plk_acq  u_fft butterfly 1 delay line (3,024), u_cand.row (1,932), u_fft butterfly 2 delay line (1,512), u_release.last_freq and new_freq (1,152 each)
plk_ctx  g_ctx.next_q (2,048), g_ctx.end_q (832), ctx_pool_q (384), g_ctx.cool_q (320), g_ctx.ch_q (320)
plk_rot  u_delay.slot (1,640), mix_hold (288), token stages (2 x 205), hb1_hold (192)
plk_mf   line_wdata_s2 (1,056), u_delay.slot (820), token stages (2 x 205), prod_i (165)
plk_tim  u_pos mem (1,280), u_delay.slot (820), pos_pipe (420), u_cordic.y_iter (300)
plk_pil  u_est.side_q (6,228), u_est.carry (5,226), s5_row, s4_row (722 each), s2_row (691)
plk_cpi  c_tok (3,485), r_tok (1,025), rd_ptr, rd_rem, wr_ptr, rd_idx (640 each)
plk_llr  tq (2,050), snr_reg (1,024), llr_tok (205)
plk_out  out_part_q (3,584), out_count_q (768), out_queue_q (384), out_buf_q (316)
plk_reg  g_ch banks: shadow, current and previous configuration and sync words (6 x 1,024), g_ch.commit_frame_q (1,024), g_ch epochs (2 x 256)
=======  ===================================================================================================

The ingest FIFO keeps one timestamp per frame instead of one per sample, which takes plk_in from 21,550 cells in its own earlier run to 10,468. Each context of plk_ctx keeps only the low RING_AW + 2 bits of its end frame and compares frames on those bits (87,803 to 59,454 cells), and plk_reg ends a commit hold on one equality per channel with a shared subtraction (72,490 to 65,574 cells). The earlier figures were taken after floorplan in the same way, from a copy at commit 5db77fb.

Paths between units
-------------------

The table lists the worst path between each pair of units that has one among the 50,000 worst endpoints, from the same run after floorplan. Ports of plk_top are marked (port). The depth counts the cells after the launching register or port.

=======  =======  =====================  =====================  =====  ======
From     To       Start point            End point              Depth  Slack
=======  =======  =====================  =====================  =====  ======
plk_chz  plk_acq  chz_frame_newest       acq_next_grid          40     +839
(port)   plk_reg  penable                reg_cnt_commit_q       16     +1,273
plk_acq  plk_chz  u_reader.req_count     u_ring.chz_acq_age_s1  30     +1,495
plk_reg  plk_in   reg_dc_shift           in_acc_q_q             26     +1,725
plk_ctx  plk_acq  ctx_stg_busy_q         u_release.new_freq     10     +1,731
plk_out  (port)   out_buf_rd_q           m_axis_tkeep           8      +1,738
(port)   plk_in   s_axis_tvalid          in_beat_data_s1        5      +1,866
plk_chz  plk_ctx  chz_frame_newest       g_ctx.gone_q           21     +1,940
plk_ctx  plk_reg  ctx_stg_busy_q         reg_cnt_confirm_q      15     +1,992
plk_reg  plk_ctx  reg_snap_cfg           ctx_stg_first_q        16     +1,995
plk_out  plk_reg  out_free_valid         reg_cnt_record_q       15     +2,014
plk_acq  plk_reg  u_release.acq_dup_evt  reg_cnt_dup_q          14     +2,049
plk_acq  plk_ctx  u_release.mine         ctx_snap_frame         15     +2,049
plk_in   plk_reg  in_ovr_evt             reg_cnt_overrun_q      14     +2,078
plk_rot  plk_mf   rot_tok_valid          sample_s1              2      +2,162
plk_tim  plk_pil  tim_tok_valid          pend_byp_q             3      +2,171
plk_out  plk_ctx  out_free_id            ctx_pool_q             16     +2,239
plk_in   plk_chz  in_rd_ptr_q            chz_wait_ovr_q         14     +2,307
=======  =======  =====================  =====================  =====  ======

Every other pair of units meets with more than +2,343 ps, the slack of the last endpoint scanned. No path between units has less than 400 ps of slack. The synchronized reset reaches 6,772 data pins, all in plk_acq, with -158,386 ps on the unbuffered net. They are listed apart (reset_data_endpoints) and left out of the figures above, because the reset net has no buffer tree before placement. The one other reset-launched endpoint is the synchronizer's own second stage.

Layout
------

make pnr takes every layout job through the stock flow, from synthesis to a routed layout with fill cells, one job after another, and then prints the results table (syn/pnr_report.py). It uses the configuration and constraints of make synth, and it runs outside CI. A job is a unit, or a submodule of a unit, built with its default parameters or with the fast ones (NUM_CH 16, NUM_CTX 8, ACQ_N 256, MAX_PILOT_SPACING 128). PNR_JOBS selects the jobs, and make -C syn pnr-<job> runs one of them.

A unit of at most 40,000 cells after synthesis is laid out whole with its default parameters. plk_ctx, plk_reg and plk_cpi drop below 40,000 cells with the fast parameters. plk_chz, plk_acq and plk_pil do not, because their smaller arrays fall below the 4,096-bit limit of the RAM wrappers and are built from flip-flops instead (plk_chz has 66,537 cells at NUM_CH 16 against 46,716 at 32). Their submodules are laid out on their own instead, with the default parameters except plk_acq_fft, which takes the fast ones.

The jobs of make pnr are listed below in the order of PNR_JOBS.

=================  ==========  ==============================================
Job                Parameters  Logic laid out
=================  ==========  ==============================================
plk_in             default     plk_in
plk_llr            default     plk_llr
plk_out            default     plk_out
plk_rot            default     plk_rot
plk_mf             default     plk_mf
plk_tim            default     plk_tim
plk_ctx-fast       fast        plk_ctx
plk_reg-fast       fast        plk_reg
plk_cpi-fast       fast        plk_cpi
plk_chz_pfb        default     filter-bank branch MACs of plk_chz
plk_chz_fft        default     channelizer FFT
plk_chz_ring       default     sample ring and frame tags of plk_chz
plk_acq_reader     default     acquisition window reader
plk_acq_dechirp    default     acquisition dechirp
plk_acq_spec       default     acquisition spectrum buffer and scans
plk_acq_release    default     acquisition duplicate suppression and release
plk_acq_fft-fast   fast        acquisition FFT at ACQ_N 256
plk_acq_cand       default     acquisition candidate table
plk_pil_est        default     pilot phase, frequency and rate estimation
=================  ==========  ==============================================

With the fast parameters plk_ctx synthesizes to 29,765 cells, plk_reg to 29,259 and plk_cpi to 38,718. Three submodule jobs exceed 40,000 cells on their own, plk_acq_fft-fast with 58,208, plk_acq_cand with 82,143 and plk_pil_est with 50,059, and the fast parameters do not bring plk_acq_cand down (86,060 cells). No job covers the logic that plk_chz, plk_acq and plk_pil hold at their own level around these submodules, which in plk_pil is the sync-word search and the pilot grid. That logic is timed only after floorplan, by make synth.

After the flow, syn/pnr_signoff.tcl loads the final layout with the parasitics that the flow extracted from it and writes the worst setup, hold, recovery and removal slack at the WC and BC corners and the number of signal nets without wires (reports/asap7/<design>/base/6_signoff.txt, with the worst paths of each corner in 6_signoff.rpt). syn/pnr_report.py reads that file, the router's DRC report (5_route_drc.rpt), the router's own count of violations and the flow's final metrics (6_report.json). It fails on a missing report, on a line it cannot parse and on a DRC count that differs between the report and the router. A layout passes when every signal net is routed, the router leaves no DRC violation, and no setup, hold, recovery or removal slack is negative at either corner. A layout whose rst_n reaches no timed clear reports recovery as none, and fails.

The rst_n port of a unit is timed from clock tree synthesis on, as described above. Every other input and output has its own minimum and maximum delay. Hold is repaired to a margin of 30 ps (HOLD_SLACK_MARGIN in syn/config.mk), because the repair times the placed design on estimated wires. The first plk_tim layout, repaired to zero, ended at -20.5 ps at the BC corner on the flip-flops that feed its register-file macro directly, because the routed clock reached the macro 23 ps later than the flip-flops. A margin of 40 ps ran plk_out out of hold buffers.

The table below gives every layout that has passed through the whole flow with the reset timed and every other present setting, as make -C syn pnr-report prints it. Slacks are in ps at the WC and BC corners (Recov and Remov are the recovery and removal checks of the asynchronous clears), cells are standard cells in the final layout, and the area is that of every instance, macros included.

================  ==========  =========  ========  =======  ========  ========  ========  =======  ========  ========  ===  ============  =========  ====  ======
Job               Parameters  Std cells  Setup WC  Hold WC  Recov WC  Remov WC  Setup BC  Hold BC  Recov BC  Remov BC  DRC  Unrouted      Area um^2  Util  Result
================  ==========  =========  ========  =======  ========  ========  ========  =======  ========  ========  ===  ============  =========  ====  ======
plk_in            default     16,623     +558.2    +84.3    +1,665.2  +145.9    +1,380.4  +38.6    +1,878.1  +149.3    0    0 of 15,787   2,206      41 %  pass
plk_llr           default     21,644     +1,267.3  +60.1    +1,386.8  +131.2    +1,758.0  +27.3    +1,758.0  +136.5    0    0 of 20,500   3,302      42 %  pass
plk_out           default     36,080     +1,243.1  +62.7    +1,843.5  +129.7    +1,757.7  +24.6    +1,965.4  +126.5    0    0 of 28,331   60,090     40 %  pass
plk_rot           default     33,501     +1,210.6  +58.5    +1,711.4  +140.9    +1,684.1  +27.6    +1,918.3  +142.7    0    0 of 32,415   8,020      43 %  pass
plk_mf            default     41,116     +774.3    +64.3    +1,773.8  +134.4    +1,661.4  +28.8    +1,935.3  +138.6    0    0 of 39,735   9,471      42 %  pass
plk_tim           default     41,668     +1,071.0  +59.5    +1,886.3  +125.8    +1,630.7  +9.0     +1,978.9  +132.0    0    0 of 39,827   6,937      42 %  pass
plk_acq_reader    default     3,317      +1,437.4  +82.9    +1,882.8  +136.6    +1,707.5  +15.0    +1,994.6  +138.1    0    0 of 2,923    2,502      42 %  pass
plk_acq_dechirp   default     12,941     +1,000.2  +66.7    +1,464.3  +151.7    +1,108.0  +29.8    +1,767.7  +147.9    0    0 of 12,327   1,433      40 %  pass
plk_chz_pfb       default     12,279     +1,494.1  +67.5    +1,934.5  +154.1    +1,932.0  +33.1    +2,022.8  +151.2    0    0 of 11,183   4,245      42 %  pass
plk_chz_fft       default     23,549     +405.3    +60.8    +2,012.4  +168.3    +798.0    +30.8    +2,059.0  +152.5    0    0 of 23,438   2,756      41 %  pass
plk_acq_spec      default     31,351     +754.0    +64.6    +754.0    +124.9    +1,425.2  +27.3    +1,425.2  +133.1    0    0 of 29,808   8,246      42 %  pass
plk_ctx           fast        30,814     +987.3    +67.1    +1,409.2  +146.4    +1,583.6  +32.4    +1,769.0  +140.7    0    0 of 29,550   4,162      41 %  pass
plk_acq_release   default     49,101     +127.7    +69.1    +127.7    +141.7    +1,066.9  +27.5    +1,066.9  +142.6    0    0 of 47,075   7,495      43 %  pass
plk_reg           fast        34,446     +551.9    +77.7    +551.9    +159.9    +1,354.2  +31.8    +1,354.2  +156.0    0    0 of 32,903   4,338      43 %  pass
plk_cpi           fast        42,120     +1,260.1  +59.9    +1,313.9  +151.4    +1,691.5  +21.1    +1,691.5  +154.6    0    0 of 39,398   11,335     42 %  pass
plk_pil_est       default     52,916     +261.5    +60.9    +1,796.1  +149.9    +1,263.8  +28.1    +1,956.8  +148.1    0    0 of 51,189   9,575      41 %  pass
plk_acq_fft       fast        60,136     +892.6    +54.2    +944.4    +144.0    +1,516.6  +6.8     +1,516.6  +147.0    0    0 of 57,555   8,083      41 %  pass
================  ==========  =========  ========  =======  ========  ========  ========  =======  ========  ========  ===  ============  =========  ====  ======

plk_in, plk_llr and plk_out were made from the RTL of commit 16a36e0, one after another on 2 cores: plk_in in 31 minutes with 5.5 GB at its peak, plk_llr in 35 minutes with 7.3 GB, and plk_out in 1 hour 56 minutes with 18.0 GB, most of it in detailed routing. The other six were made from the RTL of commit f356878, whose units other than plk_acq_cand and plk_acq_resolve are those of the present RTL, on a faster machine with 3 cores per job: plk_tim in 47 minutes with 13.0 GB, plk_rot in 45 minutes with 11.7 GB, plk_mf in 66 minutes with 15.0 GB, plk_acq_reader in 7 minutes with 2.6 GB, plk_acq_dechirp in 16 minutes with 4.5 GB and plk_chz_pfb in 64 minutes with 5.4 GB, part of it spent waiting for another job's router. plk_mf had not been routed before. plk_ctx-fast, plk_cpi-fast and plk_pil_est were made from the RTL of commit d7cbcb0, whose plk_ctx, plk_cpi and plk_pil are those of the present RTL, on 2 cores each beside another job: plk_ctx-fast in 1 hour 52 minutes with 9.7 GB at its peak, plk_cpi-fast in 1 hour 30 minutes with 15.8 GB and plk_pil_est in 2 hours 37 minutes with 16.0 GB, part of each spent waiting for the other job's router. plk_pil_est had not been routed before, and its setup slack at the WC corner, +261.5 ps, is the smallest of these layouts on a path between registers. plk_chz_fft and plk_acq_release were made from the RTL of commit 771f45e, which is the present RTL of both, on 2 cores each beside another job: plk_chz_fft in 58 minutes with 7.0 GB at its peak and plk_acq_release in 2 hours 16 minutes with 15.3 GB, part of it spent waiting for the other job's router. Neither had been routed before. plk_acq_spec was made from the RTL of commit 710ed80, which is the present RTL of plk_acq_spec, on 2 cores beside another job, with 10.7 GB at its peak. Synthesis to global routing took 12 minutes. Its detailed routing was stopped once to give the memory to another job's router and then run again from the same global routing, which with the sign-off took 43 minutes. plk_acq_fft-fast was made from the same RTL, which is the present RTL of plk_acq_fft, on 4 cores beside another job in 1 hour 24 minutes with 17.4 GB at its peak, part of it spent waiting for the other job's router. It had not been routed before. plk_reg-fast was made from the RTL of commit 771f45e on 2 cores beside another job in 2 hours 4 minutes with 10.2 GB at its peak. The machine's disk filled as its detailed routing ended, so the make step of the router failed after the router had written its database with 0 violations, and the flow was continued from that database to the signed-off layout. The worst setup check of plk_acq_release at the WC corner is the recovery of its clears, +127.7 ps, from rst_n through 13 buffers that placement and repair inserted on the way to one of its clear pins, and its worst path between registers has +649.7 ps (entry to old_same).

Placement buffered each reset net, in four levels in plk_in, and the worst recovery path of plk_in runs through them to the clear of in_acc_i_q. The setup slack is the worst of every maximum-delay check, recovery included, so at the BC corner of plk_llr it is the recovery slack. Every setup and hold figure of plk_in, plk_llr and plk_tim equals that of their layouts with rst_n cut, so timing the reset changed nothing in their clock tree repair. The hold slacks at the BC corner of plk_acq_fft-fast, +6.8 ps, and of plk_tim, +9.0 ps, are the smallest of these layouts, on paths from flip-flops into a register-file macro (from the pointer of g_pair[0].u_bf1 into its line memory, and from the context pipeline of plk_tim into the macro of u_line).

The frame tags of plk_chz_ring are read through one mux from the outputs of its 32 register-file macros, 2,048 wires. With the platform's 25 % of every routing layer held back, global routing ended with 30 overflowing edges between the macros (GRT-0116), so syn/config.mk holds back 12 % in this job alone (PLK_LAYER_ADJUSTMENT, applied by syn/route_hooks.tcl). On the same placement, global routing then ended with no overflow.

The other 2 jobs have not completed the flow with the reset timed. The router of a job with memory macros needs 10 to 18 GB, whatever the job's cell count, and that of plk_acq_cand, with 16 macros and 83,910 cells, more than 24 GB, so two routers at once exceed the machine's 24 GB and make pnr runs its jobs one after another.

=================  ================================================================================
Job                State
=================  ================================================================================
plk_chz_ring       Failed at global routing with the platform's layer adjustment, as described above. Laid out again with 12 %, it passed global routing with no overflow, and its detailed routing did not finish (2,506 violations 30 % into the first pass). A third layout, from the RTL of commit 9b2f6f6, again had no overflow, but the repair after global routing left -182.8 ps of setup slack at the WC corner on the chip enable of one register-file macro (u_ring.g_macro.g_row[13].g_col[0].u_macro/ce_in), and its detailed routing did not finish (2,020 violations 10 % into the first pass).
plk_acq_cand       Made from the RTL of commit 710ed80 on 4 cores. Synthesis, placement, clock tree synthesis and global routing took 31 minutes for 83,910 cells, and after global routing the worst setup slack at the WC corner was -4.8 ps, from the sweep_grid input (900 ps input delay) through about 2,060 ps of logic to the operand register cmp_a of the multiply-compare. The present RTL registers the terms that plk_acq_cand derives from sweep_grid, which hold for a whole sweep, so that path now starts at a register. After floorplan (make -C syn unit-acq) the worst path into cmp_a then has +705.3 ps, and that layout has not been made. Its detailed router needs more memory than the machine has. The first run was killed by the kernel at 23.7 GB, 13 minutes into the first pass. The second, from the same global routing with 16 GB of swap space added, ended the first pass with 14,582 violations at about 37 GB and was stopped during the second pass, so that plk_acq_spec could be routed.
=================  ================================================================================

Earlier layouts of plk_tim, plk_mf and plk_out ended before the present settings were in place. The first plk_tim layout was routed with no DRC violation and no unrouted net and met setup at both corners (+1,182.2 ps at WC), and it failed only on hold, as described above. plk_mf stopped at clock tree synthesis because detailed placement found no legal site for a clock buffer under its register-file macros (DPL-0036), which the wider legalization search addresses. plk_out stopped at clock tree synthesis on the limit of hold buffers (RSZ-0060), with its inputs timed from the clk port. Under the earlier constraints, with the port delays taken from the clk port and a hold margin of 40 ps, plk_in, plk_llr and plk_tim were routed and passed, with hold slacks at the BC corner of +38.6, +25.4 and +16.5 ps.

Gate-level simulation
---------------------

make gl-netlist maps every unit with the fast parameters, and plk_top around them, the way make synth does with the defaults, and joins them into fast/plk_top.v under BUILD. Two targets simulate that netlist outside CI. Both use the memory models of dv/gl/plk_macro_models.v, which, like the RTL models of the RAM wrappers, return the old word when the word being written is read and hold their read data while the port is idle.

make gl-reset runs dv/gl/plk_gl_reset_tb.v in Icarus with the platform's ASAP7 RVT cell models and empty.v. Every flip-flop and memory word starts unknown. The testbench holds rst_n low for 16 cycles and then releases it between two clock edges, with an APB read of ID started in the same cycle. It checks that:

* s_axis_tready, m_axis_tvalid, pready, pslverr and irq are low throughout the reset,
* s_axis_tready and pready rise at the third rising edge of clk after rst_n, and not before,
* the read of ID waits for pready and returns 0x504C4B52 without pslverr,
* the five outputs stay known at their idle levels for 500 more cycles, and a read of STATUS returns a known word.

make gl-test builds the top-level testbench around the same netlist in Verilator, without the bound checkers, which look inside the units, and with the probes taken at the unit ports (PLK_GATE_LEVEL). Verilator had not finished reading the instances of the Verilog cell models after 30 minutes, so Yosys first replaces each cell with the function from its Liberty file and flattens the cells into their units. The test is the burst test of make test-tb-burst-fast with seed 21, one burst under output backpressure, whose record the scoreboard compares with the bit-accurate model.

The model runs in GL_THREADS evaluation threads (default 2). Its evaluation code is compiled at -O1, and its constructors and reset code, which run once but make up nearly half of the C++, at -O0. The compile runs GL_BUILD_JOBS jobs (default 2). The netlist has no X assignments, so it is built with --x-assign fast, and --x-initial unique with +verilator+rand+reset+2 still starts every flip-flop and memory word at a random value, as in the RTL runs. The testbench prints a progress line every GL_PROGRESS cycles (default 100,000), so that you can tell a slow run from a hung one.

The netlist was mapped from the RTL of commit b60608a, which is the present RTL. The mapping reports of its units and glue add up to 627,353 cells. make gl-test ran on the netlist of commit 0b7f47c and has not been run on the present one.

===============  ===========================================================  ==============================  ===================
Target           Run                                                          Result                          Time and memory
===============  ===========================================================  ==============================  ===================
make gl-netlist  every unit and the glue mapped, SYNTH_JOBS=6                 netlist joined                  9 min 40 s, 1.1 GB
make gl-reset    519 cycles from unknown state, ID read after 2 wait cycles   passed, 0 errors                4 min 44 s, 7.0 GB
make gl-test     burst test, seed 21                                          not finished, see below
===============  ===========================================================  ==============================  ===================

The steps of make gl-test took the following time and memory on the shared 8-core machine, whose load average stayed between 14 and 32.

=======================  ====================================================  ==========
Step                     Time                                                  Memory
=======================  ====================================================  ==========
Flattening in Yosys      6 min 8 s                                             6.3 GB
Verilator                16 min 13 s                                           8.7 GB
Compile of the model     11 min at 1 job, then 36 min at 2 jobs                0.8 GB
Burst test, seed 21      stopped after 1,000,000 cycles in 35 min              0.04 GB
=======================  ====================================================  ==========

The burst test of seed 21 takes 3,697,173 cycles on the RTL build (50.9 s), and its record leaves m_axis at about 3.2 million cycles. On the netlist it reported 100,000 cycles about 9 minutes after it started, and every later progress line had the same count of offered input samples as the RTL run. It ran at about 300 cycles per second while the load average was near 28 and at about 650 once it fell to 15, so a whole run needs 1.5 to 3.5 hours. The run is slow rather than hung. It was stopped after 1,000,000 cycles, before the record was due. An earlier single-threaded run, stopped after 32 minutes of CPU time, would have needed more than 1,600 cycles per second to reach the record.

A count of the model's calls showed that it enters its NBA region five times in every clock cycle, and most of its time is spent in the netlist's logic there. Finding the events that cause the repeated entries is the next step towards a run of about an hour.

Open items
----------

The following items stand against the targets.

- In the run at commit fb12663, plk_acq had 6,772 data pins that depended on the synchronized reset, because registers without a reset were written in always blocks that reset other registers. Those registers now have reset values, and the run at commit 3452208 found no such pin.
- make -C syn unit-ctx at commit 5bdd6dc, whose plk_ctx keeps the frame of each channel's latest disable, gives 61,844 cells and +1,215.7 ps after floorplan at the WC corner, on a path from the reg_snap_cfg port to ctx_stg_first_q. A unit run takes its inputs from ports with 900 ps of input delay.
- plk_acq meets 333 MHz at the sweep start (chz_frame_newest to acq_next_grid, 40 cells) with +839 ps. The unit run had given +128 ps, because it took chz_frame_newest from a port with 900 ps of input delay, whereas in the block it comes straight from a flip-flop in plk_chz.
- Nothing is placed in make synth, so its slacks carry no wire delay and no fanout buffering. An earlier plk_in layout lost about 500 ps before repair, which would leave the worst paths in plk_acq and plk_pil near zero.
- plk_reg keeps its shadow, current and previous banks in 6,144 flip-flops with asynchronous resets, because a commit copies every named channel in one cycle and the commit proof observes the banks as registers. A banked RAM with per-channel slot pointers would hold them in one register-file macro, but it needs the proof harness to follow it.
- plk_out keeps the gathered LLRs of every context in 3,584 flip-flops (out_part_q), below the 4,096-bit limit for a RAM wrapper.
- make pnr has not finished. Only plk_in, plk_llr and plk_tim have routed layouts with the present settings, and no layout of the joined block has been made, so hold and the BC corner are checked only inside those three units.
- make synth was not repeated at the RTL of commit 53a1d07, because the machine had no cores to spare beside the layout runs. The figures above predate the latest changes to plk_acq, plk_ctx, plk_in, plk_llr and plk_pil.

