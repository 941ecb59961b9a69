Formal verification
===================

Three groups of safety properties are checked with SymbiYosys on small builds of the units that own them: commit atomicity in the register file (plk_reg), exactly-once allocation and free of contexts in the context manager (plk_ctx, alone and driving plk_out), and record framing in the record unit (plk_out). Two groups of progress properties bound the time that a confirmation waits for its START and a running context for its next token, its CLOSE included once its end is decided (plk_ctx), and the time that a closed record waits to leave on m_axis (plk_out). All of these bounds are proved, and so is the round-robin fairness of the token arbiter. Every property is written once, as a concurrent assertion of one boolean expression in dv/formal/plk_formal_props.sv. The file binds one checker to each of the three units, so Yosys proves the same text that Verilator checks in simulation.

Each group has a harness in dv/formal (plk_fv_reg.sv, plk_fv_ctx.sv, plk_fv_out.sv) and a SymbiYosys file of the same name. A harness instantiates the unit, turns unconstrained inputs into legal stimulus by construction and starts every trace in reset. Resets may also occur later in a trace. The safety tasks assume nothing else. The progress tasks add the environment assumptions listed under Progress. A fourth harness (plk_fv_ring.sv) proves that the sample ring meets the token-port assumption of the context progress tasks.

Running the checks
------------------

You run the checks with ``make test-formal``. It builds the random simulation, runs it as it is, with quick restarts and with aimed reports, and runs eleven proofs, FORMAL_JOBS of them at a time (2 by default, longest first), and prints one line per run, then ``N passed, N failed``. ``make test-formal-progress`` runs the proof of the token and CLOSE bounds. That proof takes the invariants that three proofs of make test-formal establish as given (see Induction helpers), so it holds only when make test-formal passes as well. Every proof run has a time limit in dv/formal/test.mk, FORMAL_LIMIT = 120 s unless the file sets another for that run, and the table of results lists each one. Each limit is at least 4 times the time of the run under Results, and on a fully loaded host the proofs have taken up to seven times as long, so the progress proof could then exceed its limit. If every run hung, make test-formal would end within about 20 minutes at two jobs. A run that fails, exceeds its limit, ends undecided or cannot start counts as failed. Results and counterexample traces are placed in build/formal/<harness>_<task>/.

To run one task by hand, change to dv/formal and call ``sby -f -d <work directory> plk_fv_<harness>.sby <task>``. The tasks are listed in the table of results.

Build
-----

All three harnesses use the same build.

=====================  =====
Parameter              Value
=====================  =====
NUM_CH                 2
NUM_CTX                4
ACQ_N                  16
CHIRP_N                4
MAX_PILOT_SPACING      128
MAX_PAYLOAD            16
=====================  =====

ACQ_N and CHIRP_N are reduced so that a commit frame ages out within a short trace (HOLD_FRAMES is 76 frames at this build). MAX_PAYLOAD of 16 gives two payload words per context, which is the smallest size with a full word and a partial word.

Properties
----------

Commit atomicity (plk_reg_props, bound to plk_reg):

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_commit_refusal       A COMMIT write is answered with pslverr exactly when a named channel was held at its setup phase
a_cur_from_shadow      A named channel's current bank takes the shadow bank at the edge that ends an accepted COMMIT
a_prev_from_cur        In the same cycle its previous bank and previous epoch take the old current bank and epoch
a_epoch_step           The current epoch steps by one, modulo 256
a_commit_stamp         The commit frame becomes FRAME + 1 and HELD is set
a_banks_hold           Every other channel, and every channel of a refused or empty COMMIT, keeps both banks, both epochs and its commit frame
a_held_age             HELD clears in the cycle after FRAME - CUR_FRAME reaches HOLD_FRAMES, and not otherwise
a_commit_count         CNT_COMMIT counts accepted COMMIT writes with a non-empty set
a_snapshot             One cycle after ctx_snap_req, reg_snap_cfg and reg_snap_epoch hold the current bank when HELD is clear or the preamble began at or after the commit frame, and the previous bank otherwise, as the banks stood in the cycle of the request
=====================  ==========================================================================

Exactly-once context use (plk_ctx_props, bound to plk_ctx). The checker follows each id from its START through its CLOSE to the out_free_valid pulse that returns it.

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_tok_id, a_tok_type   Every presented token has a valid type and an id below NUM_CTX
a_start_free           A START is accepted only for an id that is free, so no id is allocated twice without a free in between
a_data_running         A DATA token is accepted only between the START and the CLOSE of its id
a_close_once           A CLOSE is accepted only for a running id, so each START is followed by at most one CLOSE
a_active_count         ctx_active_cnt equals the allocations minus the frees that plk_ctx accepted, counting an allocation from the confirmation
a_active_limit         No more than NUM_CTX contexts are allocated
a_two_pending          At most two allocations wait for their START to be accepted, one on the token port and one being staged
a_drop_when_full       ctx_drop_evt pulses exactly for confirmations accepted while every id is allocated
=====================  ==========================================================================

Record framing (plk_out_props, bound to plk_out). The checker counts the LLRs of every context from the token stream and queues each record at its CLOSE.

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_hold                 m_axis_tdata, m_axis_tkeep and m_axis_tlast are stable, and m_axis_tvalid stays high, while a word waits for m_axis_tready
a_word_queued          No word is offered unless a record has been closed
a_last_at_count        m_axis_tlast is high exactly on word 4 + ceil(count / 8) - 1 of the record at the head of the queue
a_keep_full            m_axis_tkeep is 8'hFF on every word without tlast
a_keep_last            On the last word, m_axis_tkeep has the low count mod 8 bits set, or all eight when count is a multiple of 8
a_header_fields        Word 0 carries the record's context id and LLR count
a_free_after_last      out_free_valid pulses exactly in the cycle after a word with tlast is accepted
a_free_id              out_free_id is the id of that record
a_record_event         out_rec_evt pulses together with out_free_valid
=====================  ==========================================================================

Progress
--------

A progress property is a bounded response. The checker counts the cycles that a context or record has waited, and the assertion fails when the count passes its bound. Both groups are compiled only when PLK_FV_PROGRESS is defined, which the progress tasks and the simulation run define, so the safety proofs are not slowed by them.

Context progress (plk_ctx_props). The checker follows the next frame of every running context from its START and DATA tokens, and takes its end frame from the first end report, loss report or disable of its channel, as the context manager chapter orders them. It also follows every allocation that waits for its START, oldest first, with its channel and the first disable of that channel from the cycle of the confirmation on. When the START is accepted, the context starts with that end, as plk_ctx starts it from its staging register. A context is owed a token from its revisit time, CTX_REVISIT cycles after its last accepted token, whenever its next frame is in the ring or has left it, its end is known and no DATA token is left (the next frame lies after the end frame), or a loss was reported. The ring and end compares use the low RING_AW + 2 bits of each frame index, as in that chapter.

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_start_progress       A START is accepted within START_WAIT_MAX = 18 cycles of the later of its confirmation and the acceptance of the previous START
a_token_progress       A context that is owed a token has a token accepted within TOKEN_WAIT_MAX = 509 cycles
a_close_progress       Once the end of a context is known and no DATA token is left, its next token (the CLOSE) is accepted within CLOSE_WAIT_MAX = 540 cycles, counted from the later of that moment and the acceptance of its last token
a_close_wait           The CLOSE wait never exceeds the cycles since the last token plus the token wait, which ties a_close_progress to a_token_progress
=====================  ==========================================================================

The START bound was derived from the token rates in the context manager chapter. A START is issued within 12 cycles of its confirmation when tokens are accepted at once, and it may wait up to READY_WINDOW - 1 = 3 cycles behind the token before it and 3 more for its own acceptance, so START_WAIT_MAX is 12 + 2 x 3 = 18.

The token bound is counted in rounds of TOKEN_GAP = 4 cycles, each ending in round phase 0, where plk_ctx loads at most one token and decides the token in its issue stage. From the start of a wait until the context's own DATA or CLOSE token is on the port, the harness puts every round into exactly one of four kinds. In a load round a START or a token of another context is loaded. In a stall round nothing is loaded because the port still holds the token of the round before. In a decision round nothing is loaded but the issue stage begins a CLOSE or cancels a token. Any other round is idle. Each kind is then charged to events that can be counted:

============================================  ========================================  ==========================================================================
Rounds or events                              At most                                   Because
============================================  ========================================  ==========================================================================
Stall rounds                                  load rounds + 1                           A token is accepted within 6 cycles of the cycle after its load, so only the round after a load can stall
Idle rounds                                   2 + own cancels + ring exits              An idle round follows a round phase 2 without a grant, so no context was eligible two cycles before that. The waiting context is not eligible then only in its first two rounds, right after a report cancels its token, and in the cycle in which its next frame leaves the ring
STARTs                                        other running contexts + CLOSEs accepted  A START needs a free id, and an id is free again only after its CLOSE
CLOSEs of others loaded                       CLOSEs of others begun + 1                One may be in the CLOSE builder when the wait begins
CLOSEs of others accepted                     CLOSEs of others loaded + 1               One may be on the port when the wait begins
Decision rounds                               CLOSEs begun + cancels
DATA tokens of others, CLOSEs begun, cancels  grants + 1                                Each grant ends in one decision, and one grant may be pending when the wait begins. A grant made while the context's own CLOSE is in the builder is left out, because its decision falls in a load or stall round behind that CLOSE
Own grants                                    own cancels + 1 = 3                       A report cancels a token only if it changes the context, which happens at most twice after its START (a_report_cancels)
Grants to others while marked                 3 for each competition                    Round robin (a_grant_fair). A competition ends only with an own grant or the ring exit, so at most 3 + 1 = 4 end before the last one
Grants to others while not marked             1 + ring exits                            The context is idle and not marked only in the first cycles of its wait and in the cycle of its ring exit
============================================  ========================================  ==========================================================================

At 4 contexts this allows GRANT_MAX = 3 + 3 x (4 + 1) + 2 + 1 = 21 decisions and ROUND_MAX = 2 x NUM_CTX + 9 + 5 x GRANT_MAX + 2 + 1 = 125 rounds. The constant terms count the ids that can start without a CLOSE, the CLOSE and the grant that may be under way when the wait begins, the first two idle rounds and the context's own load. The factor 5 belongs to a grant that begins the CLOSE of another context. Its decision round, the round that loads the CLOSE and the START of the id that the CLOSE frees each take a round, and the two loads may each be followed by a stall. TOKEN_WAIT_MAX adds 3 cycles for the round under way when the wait begins and 6 for the acceptance of the context's own token, 4 x 125 + 3 + 6 = 509. CLOSE_WAIT_MAX adds the revisit time, (CTX_REVISIT - 1) + 509 = 540. A context with n DATA tokens left when its end is decided therefore issues its CLOSE within n x (CTX_REVISIT + 509) + 540 cycles. n is zero for an end report at or before the last accepted frame, as plk_pil sends it, and for a disable it is the number of frames from the next frame to the newest frame.

The bound is loose. It lets every grant to another context begin a CLOSE whose id is confirmed again at once, and it lets the waiting context lose its turn to both of its reports and to its ring exit. The longest token wait that the random runs reach is about a tenth of it (see Simulation).

The count relies on one rule of plk_ctx. A context whose next token is a CLOSE keeps its request in the arbiter while the CLOSE builder is busy, and its grant waits in the issue stage until the builder is free. If it dropped its request instead, a grant in that time could pass it, and other contexts that close, are freed, start and close again could pass it again without any event of its own, so nothing bounds the wait. A copy of plk_ctx with that rule fails the progress proof at its induction step on a_wait_run_end, a competition that ends with neither a grant of the waiting context nor its ring exit. The accounting and the invariants that make it inductive are listed under Induction helpers.

Arbiter fairness (plk_fv_ctx.sv, compiled with PLK_FV_ARBITER). For every context, the harness counts the grants to other contexts while the context stays marked in the arbiter's registered request vector (ctx_elig_q). The count is cleared when the mark drops or the context is granted. The assertions hold for builds with one group of eight ids, such as the formal build.

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_rr_last              The round-robin pointer of the group holds an id below NUM_CTX, or 7 as after reset
a_grant_fair           While a context stays eligible, at most NUM_CTX - 1 = 3 other contexts are granted, so it is granted no later than the fourth grant
a_grant_rank           Once another context has been granted, the count plus the ids still ahead of the context in round-robin order is at most NUM_CTX - 1, and the pointer does not rest on the context
=====================  ==========================================================================

a_grant_rank is the ranking that makes a_grant_fair inductive. Each grant goes to an id ahead of the context and moves the pointer onto it, so the ids still ahead shrink by at least one per grant. The first grant after the context is marked may come from a request vector sampled a cycle earlier and go to any id, which the rank allows. The run with aimed reports reaches 3.

Record progress (plk_out_props). The checker measures the gap between accepted words while any record is queued, and the time from each CLOSE token to the out_free_valid pulse of its id.

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_word_progress        While a record is queued, accepted words are never more than WORD_GAP_MAX = 16 cycles apart
a_record_open          A record counts as open exactly while it is in the checker's queue or its free is due
a_record_budget        The wait of an open record, plus WORD_GAP_MAX + 1 cycles for each word still to be sent up to its tlast, never exceeds the full budget plus the current word gap
a_record_progress      out_free_valid pulses for a record within RECORD_WAIT_MAX = 424 cycles of its CLOSE token
=====================  ==========================================================================

A closed record reaches the output buffer 6 cycles after its CLOSE token, a word waits up to READY_WINDOW - 1 = 3 cycles for m_axis_tready, and LLR writes of the other contexts hold off payload reads. WORD_GAP_MAX is set to 4 x READY_WINDOW = 16 cycles to cover these. At most NUM_CTX records are queued, each with HDR_WORDS + MAX_PAYLOAD / 8 = 6 words, so a record leaves after at most 24 words. RECORD_WAIT_MAX is (16 + 1) x 24 + 16 = 424 cycles, where every word may take the full gap. out_free_valid returns the id to the free pool in the same cycle, as the pair proof shows.

The progress tasks assume that the environment behaves as the chain does:

* chz_tok_ready (plk_ctx) and m_axis_tready (plk_out) are high in at least one of every READY_WINDOW = 4 cycles. For chz_tok_ready the sample ring guarantees it. Its port runs in rounds of four slots, and in the chain slot the holding register always takes a token. The ring task (plk_fv_ring.sv) proves this as a_tok_ready_window by k-induction at depth 4, and the ring checker asserts the same window in every simulation that contains plk_chz.
* No end or loss report names an id that the checker holds as free while its START token is presented or in the TOKEN_GAP - 1 cycles after any accepted token, because a START can be hidden by the token gap. The chain reports only on contexts whose tokens it has received, and an id is freed only after its record has left plk_out behind its CLOSE, so no report for a free id is left in the chain. Reports for a closed context are allowed, and plk_ctx ignores them.

Disables may arrive in any cycle, also while a confirmation is being allocated or its START waits, and a context may receive any number of end and loss reports. plk_ctx cancels a token in the issue stage only for a report that changes its context, so a context is changed by at most one end report and one loss report in its life.

The checker computes each condition from the ports. In the proofs it is assumed. In the simulation run, a wait that sees a long ready stall is exempt until the next START, the context's next token or the next word, and a context that sees an early report is exempt for the rest of its burst. The run counts the CLOSEs and records that were timed.

Covers and faults
-----------------

Cover statements in the same file mark the cases that a check must reach: a commit of both channels, a refused commit and a lookup that returns the previous bank (plk_reg), a CLOSE, a free and a second START of a freed id (plk_ctx), and a record with a partial last word and two records back to back (plk_out). The cover task of plk_fv_reg.sby reaches its three within six cycles, and the cover task of plk_fv_out.sby reaches two records back to back at 16 cycles. The plk_ctx covers need more than 45 cycles, and a cover run stopped at 45 cycles after 14 minutes without them. The random simulation reaches all of them.

To see that the checks can fail, faults were put into copies of the RTL. A plk_ctx that accepts out_free_valid for a running context fails a_active_count in the base case of the context proof at 12 cycles. A plk_out that leaves the partial last word out of its word count fails a_last_at_count and a_keep_last in the bounded check at 14 cycles, and its proof stops at a failed induction step. A plk_ctx that never makes context 3 eligible for its CLOSE fails a_wait_idle_after_loss in the simulation run after about 40,400 cycles, and after 80 cycles with quick restarts, because the waiting context is not marked in a round that no loss explains. A plk_ctx in which a closing context drops its request while the CLOSE builder is busy fails the progress proof at its induction step on a_wait_run_end. A sample ring whose holding register does not take a token in the chain slot fails a_tok_ready_window at the induction step of the ring task, and a bounded run of that task finds the failure 8 cycles after reset. A plk_out that starts the record of context 2 only when another record is queued behind it fails a_word_progress in the simulation run after about 100 cycles, and its progress proof stops at a failed induction step on the same assertion. A plk_ctx whose round-robin pointer always returns to 7 fails a_grant_rank in the simulation run after about 560 cycles, and its arbiter proof stops at a failed induction step on the same assertion.

Environment
-----------

The harnesses constrain the inputs only as the interface chapter and the unit chapters allow.

* plk_reg sees a legal APB master that starts a transfer in any cycle and holds the address and data through the access phase. Addresses are drawn mostly from COMMIT, the shadow and committed registers of both channels and COMMIT_READY, and otherwise from the whole map. Write data and strobes are free. FRAME starts at all ones after reset and steps by one on any cycle. Snapshot requests may come in any cycle, for either channel and any frame.
* plk_ctx sees confirmations in any cycle on channel 0 or 1 with any t_sync frame, any snapshot rate, token backpressure in any cycle, and end reports, ring losses and disables in any cycle for any id, frame and channel set. acq_conf_disabled is held low and every channel enable high, so a confirmation starts aborted only through a disable pulse during its allocation. The newest frame starts at any value and steps by one on any cycle. Tags are answered TAG_RD_LAT cycles after each read. In the context-only task, out_free_valid may pulse for any id in any cycle, which plk_ctx must ignore unless the id is closed. In the system and pair_prove tasks, plk_ctx drives plk_out directly and plk_out returns the frees.
* Fields that reach only token arguments and flags (frequency, metric, fraction, epoch, sync word, swap and overrun stamps, tag contents) are held constant in the plk_ctx harness, because no property depends on them.
* plk_out sees tokens in any cycle, at most one per cycle, for any id in the order START, DATA, CLOSE and the free of the id, as plk_ctx and the chain produce them. A DATA token may or may not carry an LLR. Every other argument field is zero. m_axis_tready is free.

Induction helpers
-----------------

The proofs by induction need invariants that tie each checker's state to the state of its unit, because a trace that starts from an unreachable state could otherwise hold two copies of one id or a record that the checker does not know. They are asserted in the harnesses, so they are proved together with the properties and checked in the simulation run. The context invariants in plk_fv_ctx.sv are:

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_inv_states           Neither plk_ctx nor the checker holds the unused state code
a_inv_closed           An id is Closed in plk_ctx exactly when the checker has accepted its CLOSE and not its free
a_inv_running          An id runs in plk_ctx exactly when the checker has accepted its START, or its START waits on the token port
a_inv_start_free       A waiting START belongs to an id that the checker holds as free
a_inv_once             Every id is in exactly one place: never allocated, in the free pool, being staged, or allocated
a_inv_pool             The pool pointers agree with the pool count, and neither the count nor the fresh index exceeds NUM_CTX
a_inv_pending          The checker's pending allocations are the staged one, the waiting START and a drop still to be reported
a_inv_drop             The checker's drop prediction agrees with the drop pulse register
a_inv_idle_started     A running id that waits for no token has had its START accepted
a_inv_busy             A running id that waits for a token has it granted, in the issue stage, in the CLOSE builder or on the token port
a_inv_on_way           A token on its way belongs to a running, started, busy id
a_inv_one_token        An id has at most one token on its way
a_inv_eligible         An id marked eligible in the arbiter is running and started
a_inv_winner           The registered group winner is a running id below NUM_CTX
a_inv_close_stage      The CLOSE builder is busy exactly while it prepares or holds a token
a_inv_staging          The staging step, busy and ready flags agree
a_inv_token            A full token register never holds a token of no type
=====================  ==========================================================================

The progress tasks add invariants that tie the progress counters and the waiting allocations to plk_ctx, and three that describe the first cycle after reset and the staging of a START. The start task leaves out those on the counters and allocations:

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_inv_cool             The revisit counter of plk_ctx and the checker's cycles since the last token add up to CTX_REVISIT - 1
a_inv_chan             A started context has the checker's channel, below NUM_CH
a_inv_next             The next frame in plk_ctx is the checker's next frame, plus one while a DATA token of the context is on the token port
a_inv_issue_next       The issue stage holds the next frame of the context that it issues
a_inv_held_frame       A DATA token on the token port carries the checker's next frame
a_inv_stop             A context that the checker holds as stopped by a loss is stopped in plk_ctx
a_inv_end              Unless the context is stopped or exempt, plk_ctx knows its end exactly when the checker does, with the same low end frame bits
a_inv_first_free       In the first cycle after reset every id is free in the checker
a_inv_first_cycle      In the first cycle after reset no allocation is pending and no token is presented
a_inv_stage_ready      The staging step reaches 4 exactly when the START is ready to load
a_inv_alloc_count      The checker follows as many waiting allocations as are staged or wait on the token port
a_inv_alloc_staged     The staged allocation has the checker's channel, abort flag and, once aborted, low end frame bits
a_inv_alloc_waiting    A START on the token port has the channel of the oldest waiting allocation, and its context knows its end exactly when that allocation was aborted, with the same low end frame bits
a_report_cancels       Since its START, a running context has lost no more grants to reports, counting a report hit held in the issue stage, than it has end and loss flags set, so at most two
=====================  ==========================================================================

The progress task builds the token wait accounting of plk_fv_ctx.sv (g_wait, compiled when PLK_FV_PROGRESS and PLK_FV_ARBITER are defined and PLK_FV_NO_BOUNDS is not). Its script turns every assertion that the prove, progress_inv and arbiter tasks prove into an assumption (chformal -assert2assume), so it proves only the rows below, a_token_progress and a_close_progress. Assuming what another proof has shown for every trace of the same harness loses nothing, and it lets the induction close at depth 10 instead of the 20 that START progress needs. The counts run from the first cycle of a wait until the context's own token is on the port, and each row holds for every context:

=======================  ==========================================================================
Assertion                Claim
=======================  ==========================================================================
a_port_age               A token waits on the port at most 6 cycles after the cycle of its load, unless chz_tok_ready broke its window meanwhile
a_wait_cool              A running context with a token on its way has no revisit time left
a_wait_range             Every count stays below 256, so that no sum of counts wraps
a_wait_time              The token wait is at most 4 cycles per counted round plus 3, plus the age of the context's own token once it is on the port
a_wait_rounds            At most ROUND_MAX = 125 rounds are counted
a_wait_stall             Stall rounds are at most one more than load rounds, because each follows a load round (a_wait_stall_after_load)
a_wait_idle              At most two idle rounds come first, and every later one follows a cancel of the context's own token or its ring exit (a_wait_idle_after_loss). An idle round finds the issue stage, the START staging and the CLOSE builder empty (a_wait_idle_round)
a_wait_exit              The ring exit, a cycle in which the context is idle and not eligible because its next frame has just left the ring, happens at most once, and the context is stopped after it
a_wait_cancel            The context's own cancels are no more than those that a_report_cancels counts since its START
a_wait_own               The context's own grants are at most its cancels plus the grant that it still holds
a_wait_runs              Competitions that end with grants to others in them are at most the own grants plus the ring exit, because each ends with one of the two (a_wait_run_end)
a_wait_marked            Grants to others while the context is marked are at most 3 per ended competition plus the count of the current one (a_grant_fair)
a_wait_unmarked          At most one grant to another context comes while the context is idle and not marked, at the start of the wait, and one more after its ring exit (a_wait_pass_unmarked)
a_wait_decide            DATA loads of others, CLOSEs begun and cancels are at most the grants plus one. A grant made while the context's own CLOSE is in the builder is left out (a_wait_builder)
a_wait_decide_round      Decision rounds are at most the CLOSEs begun and cancels counted, because a decision of a grant that was left out never falls in a decision round (a_wait_decide_free)
a_wait_loads             Load rounds are the STARTs and the CLOSEs and DATA tokens of other contexts
a_wait_closes            CLOSEs of others loaded are at most those begun plus the one in the builder, accepted ones at most those loaded plus the one on the port, and STARTs at most the other running contexts plus the CLOSEs of others accepted
=======================  ==========================================================================

The record invariants are kept in plk_fv_out_inv.svh, which both plk_fv_out.sv and the system harness include. In the system harness a context is open while the context checker holds it as running, and closed while it holds it as closed. The record invariants are:

=====================  ==========================================================================
Assertion              Claim
=====================  ==========================================================================
a_inv_sequence         The records that plk_out holds, taken in order from the output buffer, a pending payload read, the assembly stage, the record queue and the three CLOSE pipeline stages, are the checker's queue, with the same ids and LLR counts, and the queue pointers agree with their counts
a_inv_buffer           Walking the output buffer from the checker's word position, every entry has the id, tlast, tkeep and header fields of its place in its record
a_inv_assembly         The assembly stage continues the record exactly where the buffer ends, with the word count, last tkeep and header word 0 of that record, and is idle only between records
a_inv_counts           Every open context has the same LLR count in plk_out, after its token in the first stage, as in the checker
a_inv_owner            A context is closed exactly while its record is in the checker's queue or its free is due
=====================  ==========================================================================

The invariants refer to plk_ctx and plk_out signals by hierarchical name, so they must be kept in step with the RTL.

Elaboration
-----------

The proof scripts replace undefined values with zero after elaboration, and the plk_out and plk_ctx scripts map memories to flip-flops, which made the bounded check of plk_out several times faster. The bounded check of plk_out is built without the induction invariants (PLK_FV_BOUNDED), which only slow the solver there. The record progress task leaves out the data checks of plk_out_props and of the record invariants (PLK_FV_CONTROL_ONLY), which the record proof covers, so that Yosys removes the payload path. In two runs of the whole target on the same host, one before and one after the change, this cut its time from 209 s to 131 s. Yosys with read_slang does not build flip-flops for bits that are assigned only in the reset branch (in plk_ctx, ctx_grp_any_q above bit NUM_CTX / 8 - 1 and the unused group winners in ctx_grp_win_q) and drives them with undefined values. Without the replacement the solver may set those bits, and the arbiter then grants a context that was never started. Zero is the value that the RTL gives them after reset.

Results
-------

The table holds the results of the last runs of ``make test-formal FORMAL_JOBS=1`` and ``make test-formal-progress``, one proof at a time, so that every proof had two cores for its base case and its induction step, on a shared 8-core host with a load average of about 9. make test-formal took 237 s, of which about 40 s went to building the random simulation, and make test-formal-progress took 134 s, and 162 s in a second run of the same files. Earlier runs of make test-formal with two proofs at a time on a fully loaded host took up to 661 s, with progress_inv at 324 s and record progress at 345 s.

=======  ============  ==================  ===========  ==========  =========  ========  ========
Harness  Task          Engine              Mode         Depth       Result     Time      Limit
=======  ============  ==================  ===========  ==========  =========  ========  ========
reg      prove         smtbmc yices        k-induction  6           Proved     1 s       60 s
ctx      prove         smtbmc yices        k-induction  20          Proved     8 s       120 s
ctx      arbiter       smtbmc yices        k-induction  8           Proved     4 s       60 s
out      prove         smtbmc bitwuzla     k-induction  3           Proved     6 s       120 s
ctx      pair_prove    smtbmc bitwuzla     k-induction  5           Proved     16 s      200 s
out      bmc           smtbmc yices        bounded      16 cycles   Passed     6 s       120 s
ctx      system        smtbmc yices        bounded      24 cycles   Passed     14 s      200 s
ctx      start         smtbmc yices        k-induction  20          Proved     15 s      150 s
ctx      progress_inv  smtbmc yices        k-induction  20          Proved     59 s      600 s
out      progress      smtbmc bitwuzla     k-induction  12          Proved     51 s      660 s
ring     prove         smtbmc yices        k-induction  4           Proved     1 s       60 s
ctx      progress      smtbmc bitwuzla     k-induction  10          Proved     134 s     600 s
=======  ============  ==================  ===========  ==========  =========  ========  ========

Commit atomicity, the exactly-once use of context ids in plk_ctx, record framing in plk_out, and both groups for plk_ctx driving plk_out directly (pair_prove) are proved for every trace of their harnesses. The pair proof holds all the properties and invariants of both units at once, so no id is allocated while in use, closed twice, or freed by plk_out other than once after its record's last word.

Record progress is proved for every trace of the plk_out harness under its assumptions, so every closed record leaves and its id is returned within 424 cycles while m_axis_tready is high in one of every four cycles. Induction at depth 8 failed on a_word_progress, from states in which LLR writes hold off payload reads for several cycles in a row.

START progress is proved by k-induction at depth 20 in its own task (start), which leaves out the token bounds and the invariants on the progress counters. The progress invariants, the allocation tracking, a_report_cancels, a_start_progress and a_close_wait are proved together by k-induction at depth 20 in progress_inv, which leaves out a_token_progress and a_close_progress (PLK_FV_NO_BOUNDS). These proofs hold with disables in any cycle and any number of end and loss reports. The round-robin fairness of the token arbiter is proved at depth 8 (arbiter).

The token and CLOSE bounds are proved by k-induction at depth 10 in their own task (progress, run by make test-formal-progress), which adds the token wait accounting and takes the invariants of prove, progress_inv and arbiter as given. Every context has its next token accepted within 509 cycles of the moment it is owed one, and its CLOSE within 540 cycles of the moment its end is known with no DATA token left, as long as chz_tok_ready keeps its window, which the ring task proves for plk_chz_ring.

The bounded checks are kept beside the proofs because they report a failure as a trace from reset, while a fault that breaks an invariant deeper than the induction depth shows up in a proof only as a failed induction step. Yices did not finish the induction step of plk_out within three minutes, so the proofs that include plk_out use bitwuzla.

Limits
------

The proofs hold for the harness environments described above. The context and pair proofs do not show that a context is ever closed, only that it is closed at most once per START and that ids are neither lost nor duplicated. The record proof assumes the token order that plk_ctx guarantees, which the context proof shows, and the pair proof needs no such assumption.

The bounded system check is shorter than the life of a context. A context can issue its CLOSE no earlier than CTX_REVISIT cycles after its START is accepted, so at 24 cycles that check alone reaches no CLOSE, free or reuse of an id. The pair proof holds for every trace, including those that reach them.

The token and CLOSE bounds hold only together with the prove, progress_inv and arbiter tasks, whose invariants their proof takes as given. They are proved at 4 contexts, and the formula of ROUND_MAX is not proved for other sizes. They lie far above the waits that the random runs reach, because the count lets every event cost the most it could. The progress properties do not cover token and output ports that stall for four cycles or more. The sample ring never stalls the token port that long (ring task), but nothing bounds how long the host may stall m_axis. They do not cover an end or loss report that names a free id while its START is presented or just after an accepted token, which the chain does not send but which no proof of plk_chz or plk_pil shows. The record progress proof covers plk_out alone, with tokens arriving as the record harness allows, not plk_ctx and plk_out together. The arbiter fairness proof covers builds with one group of eight ids, and so does the token accounting that uses it. The bound checker of plk_ctx asserts the same fairness bound within every group in all simulations, but no proof covers more than one group.

Simulation
----------

The same checkers are bound in a Verilator run of the three harnesses (dv/formal/tb_plk_fv.sv). Random values drive the unconstrained inputs of every harness for four phases of 40,000 cycles, each starting from reset and reset once in the middle: plain traffic, traffic near the 32-bit frame wrap, heavy backpressure, and a high rate of confirmations and end reports. End and loss reports may name any id in every phase, also one that already had its report. A phase passes when every assertion holds and at least one START, one CLOSE and one record were seen. make test-formal runs it three times, as it is, with +aim_restarts and with +aim_reports. In the second run every confirmation is valid, the channels stay disabled and each t_sync frame lies 1,000 frames ahead of the newest, so that every context starts aborted, closes at its revisit time and is confirmed again as soon as plk_out returns its id, with m_axis_tready always high. The run also prints the longest token and CLOSE waits counted without saturation, and the most rounds that the accounting of the progress proof charged to one token wait.

==================================  ==================  ==================
Measure                             Plain run           Quick restarts
==================================  ==================  ==================
Phases                              4 passed, 0 failed  4 passed, 0 failed
Commits accepted                    989                 989
Commits refused                     7,621               7,621
Lookups of the previous bank        3,432               3,432
STARTs and CLOSEs                   1,144 and 1,114     8,874 and 8,854
Records through plk_out alone       5,349               5,349
Records through plk_ctx             1,113               8,848
CLOSEs timed and exempt             1,076 and 38        8,650 and 204
Longest START wait                  11 cycles           11 cycles
Longest token and CLOSE wait        32 and 48 cycles    33 and 64 cycles
Most other grants while eligible    2                   1
Most rounds charged to one wait     8 of 125            8 of 125
Records timed in plk_out            3,894               3,894
Longest word gap and record wait    9 and 34 cycles     9 and 34 cycles
==================================  ==================  ==================

The run with +aim_reports sends, after every grant, an end report to the granted context, or a loss report once its end is known, timed to meet the token in the issue stage, as long as the report changes the context. The token is then cancelled. It measured a longest token wait of 48 cycles and a longest CLOSE wait of 63 cycles, up to 3 other grants while a context stayed marked and at most 12 rounds charged to one wait. With both +aim_reports and +aim_restarts, run by hand, the longest token and CLOSE waits were 40 and 71 cycles, with at most 10 rounds.

The per-channel comparisons in plk_reg_props keep last cycle's values in registers instead of using $past, because $past inside the generate loop gave wrong values in Verilator 5.052.
