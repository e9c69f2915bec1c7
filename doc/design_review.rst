Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan added the
cases R10 to R14, and R15 came from a top-level test after the
completion path had landed. The changes made since then (per-tag list lines,
the bit bucket in a Write, the MSI-X merge rule, the write mux shares, the
shutdown and deletion rules) were reviewed in the same way by a reviewer who
had no part in them, which gave R16 to R20. The re-timing of the front units
(the busy state of nd_sqarb that ends deletion, controller reset and shutdown
in nd_ctl, the registered work vector and context answer, the doorbell value
checks in nd_qctx, the registered queue creation and events, and the split
firmware register file) and of the completion side (the skid buffer, tail
write and two-step drain pick of nd_cq, the event register and message
fall-through of nd_irq) were reviewed the same way by a reviewer who had no
part in them, which gave R21 to R23. The re-timing of nd_tags (the event
and count registers of the join, the look-ahead group pick, the delayed pop of
recycled tags), nd_ptrwalk, nd_rdma and the finish of nd_wdma was reviewed
the same way and gave no row. Holding SGL Reads until their first list line
and counting the weighted round robin in commands were reviewed the same way
before their RTL was written, which gave R24 to R31, and R32 came from a
top-level test after the hold had landed. Keeping refused list refills as one
pending bit per tag was reviewed the same way before its RTL was written,
which gave R33 to R37. Keeping held Reads and their first-line reads as one
bit per tag was reviewed the same way before its RTL was written, which gave
R38 to R46. The plan for SR-IOV virtual functions was reviewed
the same way before its specification was written, which gave S1 to S5,
and a review of the SR-IOV specification before its RTL gave S6 to S18.
The function reset of a VF was reviewed the same way before its RTL was
written, which gave S19 to S31. The mends of the abort scope, the
host-to-device packet of a Write, fetch grants at a function's quota, the
weighted round robin with few SQs per class and the end of a walk were
reviewed the same way before their RTL was written, which gave R47 to R59.
The turn order inside a VF, the CQE held behind a list read on AR and the
deadline rule between CQE and MSI-X addresses were reviewed the same way
before their RTL was written, which gave R60 to R69. The marking of a CQE
released by its list read, the finish of a data-less end in nd_wdma and the
one-hot row pick of the tables of nd_tags were reviewed the same way before
their RTL was written, which gave R70 to R78.
Each row gives the failing case, its severity, the fix now in the design (or
why there is none) and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The SQ head reported in CQEs advanced when the fetch read was issued.
       A CQE written while a later fetch is still outstanding tells the host
       that unread slots are free, the host refills them and the read
       returns the new entries, so old commands are lost and new ones run
       twice.
     - high
     - Each SQ keeps a consumed head that advances when a fetch slot
       retires. CQEs report it. The fetch head only sizes bursts.
     - top-level ``sq_reuse`` (the host refills every released slot while
       fetches wait on 1 µs reads; the model checks every SQHD)
   * - R2
     - A head doorbell commits in the cycle in which C2 decides "full" from
       the head read in C1. The completion parks, no drain mark is set
       because nothing was parked before, and it never posts.
     - high
     - C2 compares against the live head, including a doorbell committing
       in that cycle, on every stalled cycle. A record that parks on a CQ
       that is not full by the live head marks the CQ for draining, and so
       does a doorbell on a CQ with parked tags or a replay in flight.
     - Murphi pipeline model (``make model``); ``dv/unit/cq`` head doorbells at
       every cycle offset; top-level ``db_offsets``; ``make formal``
   * - R3
     - SQE bursts were sized without alignment. Head 1 with tail 9 gives a
       burst over 0x040 to 0x23F, which crosses 512 bytes, and head 60 one
       that crosses a 4 KiB page.
     - high
     - The burst is capped at 8 - (head mod 8).
     - ``dv/unit/sqfetch``; the 512-byte assertion in
       ``dv/sva/nd_top_inv_chk.sv`` on every top-level test
   * - R4
     - Admin and urgent shared one reserved fetch slot and 8 tags, admin
       first, so an urgent fetch could wait about 32 cycles behind admin
       (target 24). At 8 tags the reserve took every tag from I/O, and
       parked I/O completions could starve admin.
     - high
     - Admin and urgent each have a reserve of one fetch slot and
       max(1, NUM_TAGS / 128) tags. In round-robin mode the urgent reserve
       is open to the I/O queues.
     - ``dv/unit/sqarb`` reserve cases; top-level ``urgent_latency``
   * - R5
     - A Read whose last bytes are never written (a bit bucket at the end, a
       list fetch error, a misaligned PRP1, an abort, a write error before
       later bursts) never saw a last write response, so its tag leaked.
     - high
     - A mover reports a command finished when its last byte is consumed.
       In nd_wdma a data-less end rides on the newest write of its tag that
       is still in the tracker, or finishes at once when there is none
       (R73).
     - ``dv/unit/wdma``; top-level ``sgl_bucket``, ``prp_list_slverr``,
       ``prp_misaligned``, ``data_slverr``
   * - R6
     - The CQE latency was counted as 7 cycles but is 8 with stage C0, and
       more under traffic.
     - high
     - The command-table read starts in the join cycle, every context client
       has its own read port, and the write mux gives fixed priority to
       irq, cq, then wdma. The count is 7, or 8 behind one MSI-X write.
     - top-level ``latency`` (idle) and ``latency_load``, ``tput_rd512``
       (traffic)
   * - R7
     - The MSI-X budget gave nd_irq no stage of its own, and a round-robin
       write mux could add two turns (7 against 6).
     - medium
     - The table read is addressed from nd_cq's registered vector and the
       write mux puts nd_irq first. The count is 4.
     - top-level ``latency``, ``latency_load``, ``msix_burst``
   * - R8
     - 16 outstanding CQE writes against 1 µs write responses capped the
       block at one CQE per 30 cycles.
     - medium
     - nd_cq keeps 64 CQE writes outstanding.
     - top-level ``tput_rd512``
   * - R9
     - A one-stage weighted round robin over 128 queues takes about 2.3 ns
       against 2.083 ns, and a class read from RAM cannot feed it.
     - medium
     - Two-stage arbiter, class of every SQ in flops. The doorbell budget
       becomes 9 of 10 cycles.
     - ``make synth`` (nd_sqarb at the slow corner); top-level ``latency``
   * - R10
     - The host keeps an Asynchronous Event Request pending and writes
       CC.SHN. The request holds a tag at firmware, so waiting for no tags
       in use keeps SHST at 01b forever.
     - high
     - Shutdown waits only for tags not held by firmware, plus the
       firmware acknowledge.
     - ``dv/unit/ctl`` shutdown case; top-level ``shutdown_aer``
   * - R11
     - rst_n in mid-traffic leaves the endpoint expecting the rest of a
       burst and the back end holding old tags, so old transactions are
       taken as part of new ones.
     - high
     - The specification makes rst_n a reset of the neighbours too, and the
       testbench resets its models with it.
     - top-level ``reset_traffic``
   * - R12
     - The queue-deletion done event is dropped when the event queue is
       full, and the firmware waits forever.
     - high
     - Deletion done is a sticky status register that firmware clears.
       Only error-log events may be dropped.
     - ``dv/unit/regs`` event-queue overflow case; top-level ``qdel_overflow``
   * - R13
     - Sixteen shared list windows thrash when more than 16 large Reads
       interleave packet by packet, so each packet waits for a list fetch.
     - medium
     - Two 64-byte list lines per tag are kept in RAM (1,024 x 128 B) and
       refilled as soon as the walk leaves a line, in place of the shared
       windows.
     - ``dv/unit/ptrwalk`` (40 transfers of 128 KiB interleaving page by
       page on both ports)
   * - R14
     - A valid Write whose SGL contains a bit bucket was failed with 11h.
       A bit bucket in a source buffer counts as length 0.
     - medium
     - The walker skips a bit bucket in a Write.
     - ``dv/unit/ptrwalk``; top-level ``sgl_bucket``
   * - R15
     - Under 512-byte read traffic two MSI-X addresses in back-to-back
       cycles went ahead of a waiting CQE address, which then came 9 cycles
       after its last data response (target 8).
     - medium
     - The write mux serves the earlier deadline of a CQE and an MSI-X
       address. nd_cq tells whether a Read in the run behind its address is
       due or already late, and nd_irq gives the cycles its head message may
       still lose against its bound of the Interrupts table. The CQE address
       goes first when it has fewer, the MSI-X address on a tie.
     - top-level ``tput_rd512``, ``cqe_meeting``, ``cqe_meeting_three``;
       ``dv/unit/common_axi_mux``, ``dv/unit/irq``, ``dv/unit/cq``
   * - R16
     - A vector is masked after its MSI-X table entry has been read while the
       host holds AWREADY low. The old message still went out later with the
       old address and data, and no pending bit was set.
     - high
     - nd_irq checks the mask in the cycle the message enters the write path
       and sets the pending bit instead. The write mux takes an MSI-X address
       only into its output register, so the window is one cycle.
     - ``dv/unit/irq`` mask races; top-level ``msix_mask_race``
   * - R17
     - 16 CQs parked while the host withheld head doorbells are released at
       once. CQE and MSI-X addresses alternate on the write channel, the
       message queue fills and the lowest-first pending scan never gets a
       turn, so a message came 66 cycles after its CQE response.
     - medium
     - Pending vectors go ahead of fresh events in round-robin order and a
       new event merges into a vector already waiting. The bound for bursts
       faster than one response per two cycles is 2n + 8 cycles for n
       vectors and is stated in the interface specification.
     - ``dv/unit/irq`` burst cases; top-level ``drain_burst``
   * - R18
     - SHST reached 10b while the MSI-X write of the last CQE was still
       outstanding, and could while a firmware transfer was still moving
       data.
     - low
     - The shutdown wait also needs every unit that moves host data to be
       idle.
     - ``dv/unit/ctl``; top-level ``shn_open``
   * - R19
     - A deletion still running at a controller reset set its sticky done
       after the reset, and the next deletion read that old done.
     - low
     - The done status is cleared when a deletion request is accepted and at
       the controller reset.
     - ``dv/unit/regs``
   * - R20
     - With Flushes finishing in one or two cycles, a CQE reported an SQ head
       equal to its own slot, because the consumed head moved per fetch read
       rather than per SQE.
     - medium
     - The consumed head is written as each SQE is taken into a tag.
     - ``dv/unit/sqfetch``; top-level ``flush_burst``
   * - R21
     - Firmware writes 32 registers back to back and takes every B response
       at once. The register map gives both slaves one write per cycle, but
       the firmware slave now acts on a write only from its holding registers
       and only while its B register is empty, so the writes take 66 cycles
       where 36 are allowed. Filling the 4 KiB data buffer by dword writes
       takes twice as long.
     - low
     - The firmware slave takes AW and W into two-entry skids and holds up
       to two B responses, so it acts on one write per cycle from registered
       state.
     - top-level ``fw_write_rate`` (32 writes in 35 cycles); ``dv/unit/regs``
       back-to-back firmware writes
   * - R22
     - The latency path table of the design notes gives the CQE response to
       MSI-X address as the vector register of nd_cq, the table answer, the
       message queue and the write multiplexer. An idle message now passes
       the event register of nd_irq and leaves with the table answer, ahead
       of the message queue, so the table names a register that is not on the
       path and leaves one out. The count of 4 is unchanged.
     - low
     - The row now lists the vector register of nd_cq, the event register
       of nd_irq, the table answer and the write multiplexer slice.
     - ``make top-latency`` (4 cycles)
   * - R23
     - Sixteen vectors get CQE responses faster than one every two cycles.
       The interface specification now bounds each message by 2n + 9 cycles
       after its response, and nd_irq alone takes 2n + 7 from its event (39
       cycles over 16 vectors in ``make unit-irq``), which is 2n + 9 at the
       host port. The reference model still fails a message after 2n + 8, so
       a top-level run that reaches the bound fails although the block meets
       its specification.
     - low
     - The bound of the reference model follows the interface
       specification (2n + 9).
     - ``make unit-irq`` (39 cycles over 16 vectors); no top-level run
       reaches the bound (``drain_burst`` peaks at 32 of 40)
   * - R24
     - All 32 hold entries of the first hold design hold Reads whose first
       lines are on the bus. A Read
       with a Last Segment SGL1 of length 0 is loaded with hold while it
       waits in S2 for an entry, the walk fails at load and the report comes
       about 5 cycles later, matches no entry and is dropped. When an entry
       frees the Read parks and is never marked ready, so it never completes
       and a controller reset or an SQ deletion never ends.
     - high
     - Every tag has its own held bit, reported bit and RAM word, so a held
       Read never waits for room. It parks in the cycle of its load, and
       its report, which comes in that cycle or later, always finds the
       held bit set.
     - ``dv/unit/tags`` (every tag held, one with a failed load reported
       about 5 cycles after its load; reports in the cycle of the load);
       top-level ``sgl_hold_full``
   * - R25
     - CC.AMS = 1, AB = 3, every weight 0. A low SQ is granted 8 and all 8
       SQEs are read (credit 1 to -7), then the controller goes idle. Rounds
       start only while a class has a candidate, so the debt stays, and the
       next doorbell on that SQ waits 7 round starts: the first SQE read
       address comes at cycle 18 against the target of 10.
     - high
     - The burst of a weighted class is cut to its credit, so no credit goes
       below zero. A class with no work and no grant in flight is held at
       weight + 1, and the grant of a round-start cycle uses the new credits.
     - ``dv/unit/sqarb`` (doorbell after an idle period); top-level
       ``wrr_latency``
   * - R26
     - SGL1 is a Segment at 0x1038. The hold reads line 0x1000, which holds
       only the first 8 bytes of the first descriptor, and reports it. The
       back end sends D2H at once and the first segment request waits a host
       read for line 0x1040, so D2H stops for every Read. With every list at
       offset 0x38, 128 KiB Reads move about 12.5 GB/s.
     - high
     - A hold load whose segment starts in the last qword of a line reads
       both lines at load and reports after both fills.
     - ``dv/unit/ptrwalk`` (hold load at qword 7); top-level
       ``sgl_read_fast``
   * - R27
     - 32 Segment-SGL Reads retire within 64 cycles and their first-line
       reads take all 32 list read IDs for a host read. A Read already
       moving data needs its next line, waits a host read for an ID and
       another for the read, and D2H stops.
     - medium
     - Walk refills take free IDs first and first-line reads hold at most
       16 of the 32 IDs.
     - ``dv/unit/ptrwalk`` (32 hold loads against a refill); top-level
       ``tput_rd128k_sgl`` list waits
   * - R28
     - Firmware serves a data-in command with a Last Segment SGL1. The
       firmware buffer streams to nd_wdma at once, the first segment waits a
       host read, and back end D2H waits behind it for about 1 us.
     - medium
     - None in the design. Firmware transfers are at most 4 KiB and serve
       admin and vendor commands, so the stall is one host read for such a
       transfer. It is listed as a weakness in the known issues.
     - none (listed in ``dv/known_issues.rst``)
   * - R29
     - HPW = 255, AB = 3. A round start caps the high credit at 512 while
       three grants of one SQE each are in flight, and their refunds of 7
       then raise it to 533, past the cap and past a 10-bit counter.
     - low
     - Every update of a credit is capped at 2 x (weight + 1), and the
       counters are 11 bits.
     - ``dv/unit/sqarb`` (bound assertion on the credit); top-level
       ``wrr_ab7_weights``
   * - R30
     - One SQ per class, AB = 0, weights 7, 3 and 1, every SQ full. Each SQ
       can be granted again only about every 8 cycles, so the shares come out
       as a third each, not 8/14, 4/14 and 2/14 as the interface stated.
     - low
     - The interface gives the shares only while every class has an SQ that
       can be fetched in every cycle.
     - ``dv/unit/sqarb`` (one SQ per class); top-level ``wrr_ab0_weights``
       with several SQs per class
   * - R31
     - The back end takes one command per 4 cycles while SQEs arrive every 2.
       S2 always has a command waiting and kept the port first, so ready
       hold entries wait until the tags run out.
     - medium
     - When S1 and a read-back held Read both wait for S2, S1 goes first
       and the Read goes once it has lost one load (R39).
     - ``dv/unit/tags`` (slow back end with held Reads); top-level
       ``sgl_read_fast``
   * - R32
     - 33 SGL Reads with a Segment SGL1 are fetched from SQ 1 while their
       list reads take 3,000 cycles, and a Flush, a Write and a PRP Read
       are then rung on SQ 2. The 32 hold entries are taken, the 33rd Read
       waits for an entry in S1, and the three commands behind it reach
       the back end about 2,860 cycles after their doorbell instead of
       about 65, so commands that are never held wait for a list read.
     - medium
     - A held Read leaves S1 at its load and waits apart from the dispatch
       path, on its own held bit and RAM word, so nothing fetched after it
       waits for its list, and commands of S1 go ahead of ready held Reads
       at S2 (R39).
     - top-level ``sgl_hold_dispatch``
   * - R33
     - Every list read ID is taken. A segment request of tag 200 leaves a
       line slot at w4 and its refill is refused, so the tag's bit is set.
       A cycle later the prefetch looks at tag 200. The text had the look
       change nothing, yet every operation at w4 writes the bit, so the
       look would clear it with no fetch. The walk then reads the line only
       at its next request, which waits a host read.
     - high
     - Every operation type at w4 (segment requests, parked requests, fills,
       loads, looks and retries) makes the same refill decision from the
       walk state and writes the bit from it. A look that finds the refill
       wanted and no ID free sets the bit again.
     - ``dv/unit/ptrwalk_refill``; ``refill_progress`` of the walker's bound
       checker in every run; top-level ``tput_rd128k_sgl`` (no list wait)
   * - R34
     - Host latency 2 us, the back end interleaves 512-byte packets of 40
       SGL Reads whose segments hold 64-byte blocks, so about 40 refills a
       host read meet 32 IDs and the pending vector never empties. First
       lines of held Reads took no ID while a bit was set, so a new held
       Read waits until those Reads end, about 2.5 ms. Thirty-two such Reads
       fill the hold entries and dispatch stops for every queue.
     - high
     - When first lines and refused refills both wait they take turns on
       free IDs, through one turn flop in the fetch. A first line waits for
       its ID at most 12 x (L + 1) + 2 cycles with a free ID, L being the
       lines queued ahead of it, and the interface gives the added latency
       of a held Read with that bound.
     - ``dv/unit/ptrwalk_refill`` (freed IDs split between refills and
       first lines by a model of the turns); ``first_line_wait`` of the
       walker's bound checker
   * - R35
     - Tag 7 has a prefetch stream whose next two lines are in the pool, and
       other walks took all 32 IDs within the last 100 cycles. Tag 7 leaves
       a line, and its refill matches the stream but still needs a read ID,
       so it is refused. A run of tag 7's packets uses up the other line
       and parks for about 380 cycles although the line is on chip.
     - medium
     - None in the design. A copy from the pool keeps a read ID, which
       tracks the copy and its fill. The refused refill is retried as soon
       as an ID frees. It is listed as a weakness in the known issues.
     - none (listed in ``dv/known_issues.rst``)
   * - R36
     - One ID is free and the only pending bit was taken for a retry. The
       First list line text let a first-line read take the ID, because no
       refill took one and no refused refill waited, while Refused refills
       forbade it because a retry was in the pipeline.
     - low
     - The rule for first-line IDs is stated once, in Refused refills, and
       First list line points to it.
     - ``dv/unit/ptrwalk_refill``
   * - R37
     - The text gave no bound from a refusal to its refill, none from a
       first-line entry to its ID, and did not say what a refusal leaves in
       the walk state, whether a non-held load sets the bit, the group size
       at small builds, the abort timing or whether the walker's idle
       output covers pending refills.
     - low
     - Refused refills gives each of them. A refusal leaves the slot empty
       and the list position where it was, the abort clear is a level
       applied every cycle, and the idle output waits for every bit and
       retry. The bounds are 8 x NUM_TAGS + 2 and 12 x (L + 1) + 2 cycles
       with a free ID.
     - ``refill_progress``, ``refill_none_at_load`` and ``first_line_wait``
       of the walker's bound checker
   * - R38
     - A held load whose segment starts at qword 7 reads two first lines.
       The first to return fails with SLVERR and reports at once, and the
       second returns OKAY later and reports again. The stale reported bit
       in nd_tags then makes the next held Read on that tag ready at its
       park, before its own line, and a reused tag can get an early report
       from an old fill.
     - high
     - The walker reports exactly once per hold load: a failed first-line
       fill clears the first-line marks of both slots, so the other fill is
       an ordinary read-ahead fill without a report. nd_tags clears its
       reported vector at ``ctl_clear``, and its checkers assert one report
       per hold load.
     - ``dv/unit/ptrwalk`` (qword-7 held loads with SLVERR on the line that
       returns first, both orders, with and without reuse of the tag before
       the late fill, one report per load asserted); ``one_report_per_hold``
       of the hold checker; top-level ``sgl_read_list_slverr``
   * - R39
     - A held Read in the read-back register won S2 in the cycle in which a
       fresh command became ready in S1, so the fresh command reached
       ``be_cmd_valid`` a cycle later than on an idle controller.
     - medium
     - Fresh commands go first. A held Read wins only after it has lost one
       load, through ``tags_turn_hold_q``, which is set when it loses and
       cleared when it loads. With a back end that takes every command, S1
       never offers in two cycles running, so held Reads use the cycle in
       between. With a slow back end the two alternate.
     - the fresh-command assertions of the dispatch checker in every run;
       ``dv/unit/tags`` (slow back end at random and every fourth cycle);
       top-level ``sgl_hold_dispatch`` (against the idle figures)
   * - R40
     - The first-line bound of the walker depended on the traffic: a retry
       held at w0 by other operations for 8 cycles made 16 counted cycles
       against a bound of 15.
     - medium
     - The walker's turn between first lines and refused refills is made
       independent of the traffic at w0, or the bound is stated as a target
       that the walker's bound checker asserts (Refused refills).
     - ``dv/unit/ptrwalk`` (a retry held at w0, with the bound checker)
   * - R41
     - The pick path of H1 was too long for one stage: the 32:1 group
       select, a 32-bit find-first and a 2:1 select, then the fan-out to
       1,024 bit clears, 32 pointers, the RAM address and the look-ahead's
       exclusion.
     - medium
     - The take is registered. The bit clears, the pointer moves, the
       look-ahead's exclusion and the RAM read work from that register a
       cycle later, and the pick gives nothing in that cycle, so takes are
       at least two cycles apart. Only the select and the find-first stay
       in H1.
     - ``make synth-tags`` and ``make synth-ptrwalk``; ``dv/unit/common_arb``
       (the registered take against a model of the order)
   * - R42
     - The text did not say whether the group pointer moves on every
       registered group or only on a take, nor when ``tags_turn_hold_q``
       flips.
     - low
     - The group pointer moves on a take only (Common library, Held Reads),
       and Held Reads states when the turn flop is set and cleared.
     - ``dv/unit/tags`` (group order with takes blocked every second and
       every third cycle, ready tags in several groups)
   * - R43
     - ``ctl_clear`` left the held and reported vectors, the pointers, H0
       and the read-back register alone.
     - low
     - ``ctl_clear`` clears them. They are empty then, and the hold checker
       asserts it.
     - ``clear_finds_hold_empty`` of the hold checker; ``dv/unit/tags``
       (held Reads after ``ctl_clear``, ``rst_n`` with held Reads)
   * - R44
     - The interface bounds of a held Read could not be checked at the
       ports. They were counted from the cycle in which the walker queues
       the line, from IDs that count as free when the pipeline takes a
       fill, and without the cycles in which a Write waits for its H2D job.
     - low
     - Back end command counts the dispatch bound from the RLAST of the
       line's read, with an allowance of 12 cycles for the walker, counts
       every cycle with ``be_cmd_valid`` low or ``be_cmd_ready`` high, and
       adds one cycle per firmware transfer.
     - the nd_tags part (4 x NUM_TAGS + 6 port cycles from the report)
       asserted by the dispatch checker in every run; the walker's
       allowance is not asserted
   * - R45
     - "Any number of Reads up to NUM_TAGS can be held" overclaimed: the
       admin reserve of max(1, NUM_TAGS / 128) tags and the tag credit keep
       fewer I/O Reads held, and a command that finds no free tag waits for
       one, held Reads included.
     - low
     - Back end command says so.
     - ``dv/unit/tags`` (every tag held, then all but four held while
       Flushes, Writes and PRP Reads pass)
   * - R46
     - The text did not say what a look of the list prefetch at a held walk
       does next: whether the tag leaves the prefetch queue and when a
       stream starts.
     - low
     - First list line states it.
     - ``dv/unit/ptrwalk`` (a look at a held walk, then a stream after the
       report)
   * - R47
     - A firmware abort is taken in the cycle after a matching tag was
       freed, and the tag goes to a new SQE of the same SQ. A snapshot of
       the tags in use taken then could still hold the freed tag, and the
       scan would mark the new command.
     - medium
     - The snapshot is the active vector of the take cycle, and each bit
       drops as soon as its tag stops being active, which comes before the
       free, so a reused tag never carries it. The SQE in dispatch stage 1
       is matched at the take.
     - ``dv/unit/tags`` abort scope phase (CID reuse while the scan runs);
       ``scan_marks_named`` and ``new_marks_named`` in ``nd_tags_chk``;
       top-level ``abort_cid_reuse``, ``abort_meets_free`` (three seeds at
       two builds)
   * - R48
     - The scope of an abort was given by the cycle the request is taken,
       which no port shows, and the row of an abort meeting a back end done
       said that the abort status always wins.
     - low
     - Requests that meet gives the rule at the ports: a command whose SQE
       read is issued after FW_ABORT_STATUS has read BUSY 0 is never
       aborted by that request. The abort status wins once the tag is
       marked.
     - top-level ``abort_late_sq``, ``abort_cid_reuse``,
       ``abort_meets_free``
   * - R49
     - A back end that holds ``be_cmd_ready`` for a Write until its H2D
       data appears deadlocks once the packet waits for the command
       handshake.
     - medium
     - The interface requires the back end to take a Write command without
       waiting for its H2D data. The first beat comes no earlier than the
       cycle after the handshake.
     - the back end model checks every H2D beat against its handshake in
       every top-level run; ``h2d_before_cmd``, ``be_cmd_stall_mix`` (two
       seeds, command stalls of up to 3,000 cycles)
   * - R50
     - A firmware host-to-device transfer queued behind a Write whose
       command the back end holds waits with it, so the firmware command's
       CQE waits on the back end command port.
     - low
     - The job queue stays in order, and the interface (Back end data)
       states the wait.
     - top-level ``fw_xfer_behind_write``
   * - R51
     - The PF holds most of its tags, so it is short of the ample margin. A
       PF admin grant in flight then holds the urgent SQ until that grant's
       fetch done, about five cycles beyond the one admin grant that the
       urgent bound allows for.
     - high
     - None in the RTL. Letting the urgent SQ pass that hold would size
       grants to zero again. The interface and the microarchitecture state
       the extra wait. Measured, the urgent fetch stays well inside its 24
       cycles.
     - top-level ``urgent_quota_latency`` (200 urgent doorbells with the PF
       within 80 tags of its quota: at most 15 cycles)
   * - R52
     - A function short of its ample margin has one fetch in flight at a
       time. The interface said the arbiter misses no cycle while a
       function below its quota has a fetchable SQ.
     - medium
     - Stage 2 passes the turn to a VF or the fallback, so a cycle is idle
       only when nothing else can be granted. The interface sentence now
       names the exception.
     - ``dv/unit/sqarb`` cycle model (every idle cycle checked against the
       model); top-level ``turn_quota_rr``, ``turn_quota_wrr``,
       ``turn_quota_vf``
   * - R53
     - A TAG_QUOTA written below the tags held while grants of the function
       are in flight can still size one of them to zero.
     - low
     - The interface says that a new quota acts on fetches sized after the
       write.
     - none, the text only
   * - R54
     - VF SQs b and c of one function lie apart. b is granted, c is skipped
       because its function was served, and at the round end b is granted
       again before c.
     - low
     - A turn bit per VF SQ. A VF grant marks its SQ while another SQ of the
       function has work, and a marked SQ is skipped while such an SQ
       remains.
     - ``dv/unit/sqarb`` VF turn cases; top-level ``turn_quota_vf``
   * - R55
     - A VF SQ created with QPRIO high and kept full could make the PF's
       high class look busy forever, so it would never spend its credit
       and the PF's medium and low classes would starve.
     - high
     - None needed. A class has commands only through the SQs of the PF's
       own weighted groups, and a VF SQ is in the VF group whatever its
       QPRIO.
     - none, not a fault of the design as built
   * - R56
     - With the PF in weighted round robin, high holding credit with its
       SQs in flight and medium and low out of credit, the round end
       would grant the PF's mechanism, which grants nothing.
     - medium
     - The PF counts as having a candidate only when one of its classes can
       be granted now, so the round end grants the fallback. Near the
       quota the idle cycles of R52 remain, as the interface states.
     - ``dv/unit/sqarb`` cycle model; top-level ``wrr_no_idle``,
       ``wrr_drain_midround``
   * - R57
     - A look of the list prefetch queued before a walk ends returns after
       the CQE and starts a stream on the rest of the list, or looks at a
       new walk of the reused tag.
     - medium
     - An over bit per tag, set when the walk leaves no length or fails and
       when nd_rdma finishes the tag, cleared by a load. A look, a refill
       or a late line of a walk that is over starts nothing.
     - ``dv/unit/ptrwalk`` list end phase (Read, Write, held Read, with and
       without tag reuse); ``no_list_read_after_walk`` in
       ``nd_ptrwalk_chk``; top-level ``list_after_cqe_read``,
       ``list_after_cqe_write``, ``list_after_cqe_held``
   * - R58
     - A list read decided before the walk ends waits for the host's AR
       ready and is accepted after the CQE.
     - medium
     - Reads of the tag not yet presented end as failed reads with no bus
       access. A read already presented cannot be withdrawn and is taken
       when the host allows. The read multiplexer holds the tag of the
       walker read on AR, and the join of nd_tags keeps the CQE of that
       tag back until the host has taken the read.
     - ``dv/unit/tags`` list read phases; ``dv/unit/common_axi_mux`` list
       copy; ``no_read_of_listed_tag`` in ``nd_tags_join_chk`` and
       ``nd_top_list_chk``; top-level ``list_after_cqe_ar_stall``
   * - R59
     - If the end of a walk also dropped the first-line read of a held Read
       whose tag an abort, a deletion or CC.EN clear had marked, the Read
       would never be reported, never dispatched and its tag never freed.
     - high
     - First lines are still read whatever the abort mark, and a walk is
       over only at its last segment or at nd_rdma's finish, so every hold
       load gets its report.
     - top-level ``sgl_hold_ccen``, ``sgl_read_cc_disable``,
       ``cc_disable_mixed``
   * - R60
     - A wait bit set by a grant that passed an SQ while the previous SQ of
       the VF was in flight, and cleared only once no other SQ of the VF was
       in flight, kept a VF that is granted every cycle waiting on it for
       good, or let an SQ that the wait released pass the marked one.
     - high
     - A grant marks the SQs of its group or VF that it passes while the
       group has a fetch in flight, and clears the marks when it has none.
       The group waits as a whole while a marked SQ holds SQEs and a fetch
       of the group is in flight. Fetches end in grant order, so the wait
       ends within one fetch time and the pointer then gives the marked SQ
       its turn.
     - ``dv/unit/sqarb`` late-SQ phases of the PF and of VFs 1 and 2,
       ``no_pass_in_flight`` in ``nd_sqarb_chk``; top-level
       ``turn_vf_reads``, ``turn_vf_reads_ab0``
   * - R61
     - An SQ that gets SQEs after its turn went by while a fetch of its
       group was in flight makes the group wait, so a cycle goes unused
       although the function is far from its quota.
     - low
     - Accepted. The wait is stated in the interface specification
       (Arbitration between functions) beside the waits near a quota.
     - ``dv/unit/sqarb`` idle-cycle count of the late-SQ phases
   * - R62
     - The candidates found in the cycle of a grant still see the pointer
       from before it, so one of them could go ahead of an SQ that comes
       first in the new order.
     - medium
     - Stage 2 holds back for one cycle the candidates of the VF just
       granted at or below the grant, those above the old pointer too when
       the grant wrapped round the VF, and the other SQs of a VF whose
       candidate was not granted.
     - ``dv/unit/sqarb`` VF phases at AB 2 and AB 0 and ``vf_turn_wrap``;
       ``no_pass_eligible`` in ``nd_sqarb_chk``; top-level
       ``turn_vf_reads_ab0`` in the coverage build
   * - R63
     - An SQ deleted and created again, or moved to another VF, kept the
       ahead bit of its old place and could be granted ahead of SQs that
       held SQEs.
     - medium
     - An SQ that joins a VF starts behind the pointer of the VF.
     - not covered by a test; no test moves an SQ between VFs while others
       hold SQEs
   * - R64
     - Keeping the CQE behind a list read that the host holds on AR puts the
       CQE address past 8 cycles from the last data write response, which
       the requirements ask for.
     - medium
     - The interface specification (Data pointers) counts the 8 cycles from
       the later of the last data write response and the cycle after the
       host accepts the list read, with an example.
     - reference model bound; top-level ``list_after_cqe_ar_stall``,
       ``list_after_cqe_ar_hold``
   * - R65
     - A tag released when the host accepts its list read asks for the
       table read behind data write responses, so a run of data responses
       of other Reads in the cycles after the acceptance delays its CQE past
       8 cycles from the acceptance.
     - low
     - The list wait register counts the cycles its released tag loses at
       the read port. A record read in the first or second cycle after the
       acceptance leaves due, and one read later leaves due and late
       (``tags_rec_late``), which nd_cq loads into the late flag of C0, so
       its CQE address gives no cycle to an MSI-X address that can still
       wait. The meetings that still miss the bound are R70.
     - ``dv/unit/tags`` directed list cases (one, two and three lost
       cycles, a record held at the port); ``dv/unit/cq`` records marked
       late; top-level ``list_release_meeting`` and ``list_release_sweep``
       (known failures through R70)
   * - R66
     - The rule holds at the AXI port only. The data of a list read accepted
       just before the CQE can return after it.
     - low
     - The interface specification states the rule at the host port and
       says that the data may return after the CQE.
     - ``nd_list_late_mon`` of every top-level run
   * - R67
     - Four or more Reads whose last data responses come in consecutive
       cycles, meeting two MSI-X messages of paced traffic, need more
       addresses than the write port has cycles, so no order meets both the
       CQE target and the MSI-X bound.
     - low
     - The write multiplexer serves the earlier deadline and lets the MSI-X
       address go on a tie, so the MSI-X bound holds and one CQE address
       comes at 9 cycles. Three Reads meet both bounds. The four-Read case is
       listed in dv/known_issues.rst.
     - ``dv/unit/common_axi_mux`` meetings of three CQE addresses and two
       messages; top-level ``cqe_meeting_three``, ``cqe_sweep``; the
       four-Read case not covered by a test
   * - R68
     - A spare count loaded from the bound alone, when the address first
       shows, let a message that had waited in the queue behind another one
       pass its bound.
     - medium
     - Queued messages count their slack down while they wait, and each
       entry is kept at or below the slack of every message behind it less
       their distance. A message from the pending vector, and every message
       while a pending vector waits, gets none.
     - ``dv/unit/irq`` slack phase; ``aw_slack_down`` and
       ``aw_slack_pending`` in the checkers; top-level ``msix_flush_rr*``,
       ``cqe_sweep``
   * - R69
     - An unmask, timer or threshold message has no bound in the Interrupts
       table, yet the plan gave it a count that a CQE address could exhaust
       or wait on.
     - low
     - Such a message starts with no slack, except a coalesced fire with
       another CQE event in the 30 cycles before it, so it goes ahead of a
       CQE address that has a cycle to spare and behind none that is late.
       A late CQE address meeting such a message is the listed limit of RH.
     - ``dv/unit/irq`` slack phase; top-level ``coal_mix``
   * - R70
     - Two Reads whose last data write responses come in the cycle the
       host takes a list read and the next leave the released CQE address
       and theirs to the write port in the three cycles from 6 to 8 after
       the acceptance. An MSI-X address at its idle bound that must also go
       in one of them (a lone Flush CQE response 3 to 5 cycles after the
       acceptance) leaves no order that meets every bound. Three such
       responses, or any three cycles lost at the read port, put the
       released CQE address past its bound with no message.
     - low
     - None for these cases. The bound of the interface specification
       (Data pointers) counts from the cycle after the acceptance and
       stays. The message goes on the tie and one CQE address comes a
       cycle after its bound. The meetings that fail in the tests are
       another case: two Flush CQE responses in consecutive cycles make a
       faster burst, whose bound would let both messages wait, but nd_irq
       decides the class of a message from the events before it and gives
       the first one no slack. Raising that slack once the next event has
       reached nd_irq comes a cycle too late, since the message shows its
       address in that cycle, so a mend needs the class a cycle earlier, and
       is not built. All are listed in
       dv/known_issues.rst.
     - top-level ``list_release_meeting`` and ``list_release_sweep``
       (known failures, the burst case); the idle-bound case and the case
       of three responses not covered by a test
   * - R71
     - A second tag that finished while its list read was on AR, right
       after the host took the first tag's list read, pushed the first,
       already released, into the pending vector unmarked and with its lost
       cycles forgotten, so a pending Flush of the same group could go
       first and its CQE address could miss its bound.
     - medium
     - The list wait register has two entries served oldest first, each
       counting its own lost cycles. A third tag can come in only after the
       first entry has lost two cycles, and it pushes the second entry to
       the pending vector, where the pick reads it due and late.
     - ``dv/unit/tags`` list cases of the second entry and of the push;
       ``list_second_behind`` and ``list_push_late`` in ``nd_tags_join_chk``
   * - R72
     - Replays, the final read of a fix and a record held at the port of
       nd_tags also keep a released tag from the read port, so a count of
       data write responses alone leaves its record due when it is late.
     - low
     - The count runs in every cycle in which the released tag asks for
       the read and does not get it, whatever the reason.
     - ``dv/unit/tags`` list case with a record held at the port; replays
       and fix reads are not directed
   * - R73
     - A firmware transfer whose end is dropped (no write at all, or every
       write dropped after an error response) found the last write of an
       earlier transfer on the same tag still in the tracker and set its
       finish flag there, so the two transfers reported one end and the
       firmware command never completed.
     - high
     - A data-less end rides only on a write that ends no transfer yet.
       When the newest write of its tag already ends one, the data-less end
       waits at the head of the AW queue until that write has retired, and
       then finishes on its own.
     - ``one_finish_per_retire`` in ``nd_wdma_track_chk``; ``dv/unit/wdma``
       back-to-back ends; top-level ``fw_xfer_same_tag``
   * - R74
     - A bound counted from 80 cycles after the back end's last beat of a
       Read that ends in a bit bucket cannot be kept. The block passes over
       the bucket in D2H order, behind other commands' data, the walker's
       answers (which can wait on any command's list line), firmware
       packets and stalled writes, and a run of data responses that finish
       other commands can hold a data-less finish back.
     - medium
     - The interface specification (Data pointers) counts such a Read's
       bound from the later of its last data write response and the first
       cycle without a data write response at or after the cycle in which
       the block presents a write of data given after the Read's last beat,
       or 400 quiet cycles after that beat.
     - reference model bound; top-level ``bucket_cqe_pair``,
       ``bucket_cqe_mix``, ``bucket_cqe_hold``, ``bucket_cqe_random``,
       ``sgl_read_fast``
   * - R75
     - With 64 writes in the tracker its read and write pointers are equal,
       so a test of liveness by the pointers sees no live slot and a
       data-less end could finish ahead of its own data write. A finish
       flag set on a slot in the cycle it retires would stay on it and end
       the next command to use the slot early.
     - high
     - Each slot has a valid flop, set at the push and cleared at the
       retire. The finish flag is cleared at the push and at the retire,
       and a data-less end meeting the retire of its slot forwards its
       finish to that retire instead of setting the flag.
     - ``dv/unit/wdma`` sweep of the response through the check and
       register-full cases; ``flag_never_dead`` and ``flag_only_on_free_slot``
       in ``nd_wdma_track_chk``
   * - R76
     - A word of the last-slot RAM that no write has set since reset is
       unknown, and in a netlist started from X it reached the flag write.
     - low
     - A written bit per tag, cleared by reset and ``ctl_clear``, forces
       the slot of an unwritten tag to a miss.
     - ``dv/unit/wdma`` end with no write since reset; ``make gate-level``
   * - R77
     - The record leaves four tables (A, B, C, D) together, so a faster
       row select on table A alone would leave the status and dword outputs
       over their budget.
     - low
     - Every table of nd_tags, and the queue table, picks its tile row
       from a one-hot register. The register loads with every read of the
       table, the fix pass included, and holds while the record waits.
     - ``make pnr-run-tags``; ``dv/unit/common_ram`` one-hot sizes;
       ``dv/unit/tags``
   * - R78
     - Replays and the final read of a fix take the read port ahead of a
       tag finished by a data write response, which then comes from the
       pending vector a cycle late and unmarked, so an MSI-X address can
       take its one spare cycle as well.
     - low
     - None yet. Replays come only from a CQ that was full and fixes only
       for commands with an error or abort, so the case needs a full CQ or
       an error beside a Read's last response. Listed in
       dv/known_issues.rst.
     - not covered by a test
   * - S1
     - CC.SHN of a function ran the function's reset drain. A VF with Writes
       in the back end's cache and no command held reached SHST 10b at
       once, without a firmware request or acknowledge, so the cache was
       never flushed. With commands in flight the drain aborted them,
       cleared the queues and stopped the admin SQ, where a shutdown must
       let them complete.
     - high
     - Shutdown of a function is not a drain. It stops the function's I/O
       grants only, keeps its admin SQ served, lets its commands complete
       and post, asks firmware, and sets SHST to 10b once firmware has
       acknowledged and every tag of the function is held by firmware. RDY
       stays 1. Until the function reset is built, the PF keeps the
       shutdown of the release and a VF's CC.SHN is stored only
       (:doc:`interface`, section Functions).
     - top-level ``sriov_shutdown_vf`` (a VF and the PF shut down in
       mid-traffic, every command completes with its status, the
       acknowledge gates SHST, the other functions keep running), which
       comes with the function reset work; the NUM_VF = 0 build runs the
       release's shutdown tests unchanged
   * - S2
     - Drains ran one function at a time. Clearing VF Enable with 32 loaded
       VFs raises 32 FLRs, VFs 2 to 32 keep fetching and writing under
       Requester IDs that no longer exist, and the last FLR ends after 32
       drains back to back, past the FLR time of PCIe.
     - high
     - The stop, abort and discard of every function are set in the cycle
       its reset arrives, and the wait for its transactions is watched for
       every draining function at once. Only the short clear steps take one
       function at a time. The FLR ports and their handshake are specified
       now, and ``pcie_vf_flr_done`` stays low until the function reset is
       built.
     - top-level ``sriov_flr_all`` (every VF reset at once under load, no
       host transaction of any of them after its request, every FLR done
       within the slowest single drain plus the clear steps), which comes
       with the function reset work
   * - S3
     - NS_ATTACH could be written only while the function was disabled, so
       a namespace detached from an enabled VF, which NVMe allows, stayed
       usable, and its Reads and Writes reached the back end after the
       namespace had been attached to another VF.
     - high
     - NS_ATTACH and TAG_QUOTA can be written at any time and act on the
       SQEs decoded (or fetches sized) after the write. A barrier bit per
       function sets once every SQE and tag held at the write has been
       freed, counted by an epoch per function in nd_tags, and firmware
       completes the detach only then.
     - top-level ``sriov_ns_detach`` (an NSID detached from a VF in
       mid-traffic, every later command of that VF to it goes to firmware,
       the barrier sets only after the older tags are freed)
   * - S4
     - One queue-deletion machine served every function. A VF deleting an
       SQ whose completions were parked on its own full CQ, with the host
       withholding the head, kept BUSY set, so no other function could
       delete a queue.
     - medium
     - A deleting bit per SQ and CQ, finished on the conditions of that
       queue, abort scans queued behind each other, done reported per queue
       and cleared by the function's drain. Until the function reset work
       lands the single deletion of the release stays, so the case remains
       open.
     - top-level ``sriov_qdel_held`` (a VF deletion held by a withheld CQ
       head while the PF and another VF delete and create queues), which
       comes with the function reset work
   * - S5
     - Vector state outlived its owner. A pending, unmasked vector moved to
       another VF sent the old owner's message address and data under the
       new VF's Requester ID.
     - medium
     - A vector whose owner changes through a VBASE or VCOUNT write is
       masked, its pending bit cleared and its coalescing and timer turned
       off in the cycle after the write. The function reset will clear the
       vector state in the same way.
     - top-level ``sriov_vector_move`` (a vector pending when it is moved
       to another VF, no message until the new owner writes and unmasks the
       entry); the case of a vector pending at a function reset comes with
       the function reset work
   * - S6
     - A VF's ranges were not checked against what is in use. A VF given
       QBASE = 0 had its admin pair loaded over the PF's admin pair, one
       given VBASE = 0 shared vector 0 with the PF, a VF enabled on a pair
       that an I/O queue of another function already uses overwrote that
       queue, and a VBASE or VCOUNT write could take a vector away from a
       CQ that still signals on it.
     - high
     - A write of QBASE = 0 or VBASE = 0 for a VF is rejected. A VF enable
       whose pair QBASE already exists (SQ or CQ) fails with CFS. A VBASE
       or VCOUNT write that would change the owner of a vector whose bound
       bit is set is rejected. nd_qctx sets the bound bit of a vector when
       a CQ is created on it and clears it when a CQ on it is deleted and
       at ``ctl_clear``. With two CQs on one vector the first deletion
       clears the bit, and firmware's range rule then covers the other.
     - top-level ``sriov_range_guard``
   * - S7
     - A VF's CC.EN written 1, 0 and 1 again while its RDY stayed 1 (the
       clear is not acted on yet) raised a second enable, which loaded the
       admin pair again over a live pair with commands in flight.
     - high
     - A rise of a VF's CC.EN while its RDY is 1 is stored in CC and does
       nothing else. The reset of a VF comes with the function reset work.
     - top-level ``sriov_vf_reload``
   * - S8
     - Decode recognised the admin SQ by global QID 0 only, so a VF's
       Create I/O SQ, Delete I/O SQ or Get Log Page (opcodes 00h to 02h)
       on its admin SQ was decoded as a Flush, Write or Read and sent to
       the back end.
     - high
     - Decode takes the admin class of the SQE from its fetch slot
       (``CRD_ADMIN``), which nd_sqarb gives every SQ with the admin bit,
       and never looks at the global QID.
     - top-level ``sriov_vf_admin`` (opcodes 00h, 01h and 02h on a VF's
       admin SQ all reach the mailbox)
   * - S9
     - The barrier after a detach waited on every tag held at the write,
       including the Asynchronous Event Requests that firmware holds until
       an event occurs, so it could stay clear indefinitely and the
       Namespace Attachment command never completed.
     - high
     - A tag leaves the count of the old epoch when decode sends it to the
       mailbox as well as when it is freed, and a tag held by firmware at
       the write never enters it. The barrier then shows that no command
       of the function from before the write is left in the back end.
     - top-level ``sriov_ns_detach`` with an AER held by firmware across
       the detach
   * - S10
     - The plan did not say what happens when a barrier write meets a tag
       free or a fetch of the same function in one cycle, so a count off by
       one either set the barrier early or never.
     - medium
     - The old count loads the function's next-state count less the rise
       of that cycle, and the fetches counted in that cycle get the new
       epoch.
     - ``dv/unit/tags`` case with a free, a mailbox dispatch and a fetch in
       the cycle of the write; bound checker assertion that the old count
       equals the tags of the function held with the old epoch outside
       firmware
   * - S11
     - The PF's urgent SQ used the same quota room as its normal SQs, so
       a PF at its quota with normal traffic held its urgent SQ off for as
       long as the normal commands took to finish, far past the 24 cycles.
     - medium
     - The PF gets three room flags (normal below quota - 2R, urgent below
       quota - R, admin below quota, with R = max(1, NUM_TAGS / 128)), a
       VF two (I/O below quota - R, admin below quota), and the burst cut
       of nd_sqfetch uses the same limits.
     - top-level ``sriov_urgent_quota``
   * - S12
     - In a cycle model of the served-mask arbiter with 8 functions the
       shares were PF 175 against 118 for a VF, and VF 8 got 220 with
       interleaved SQs. A round that ended while every function with work
       was in debt loaded the debt bits as served bits and left the PF, and
       whichever VF the fallback favoured, ahead every round.
     - medium
     - When a round ends while every function with work is in debt, no
       served bit is loaded, the fallback candidate is granted, and the PF
       takes the first turn of the new round.
     - top-level ``sriov_shares`` (8 functions, contiguous and interleaved
       SQs, each within 5% over 1,000 commands); ``dv/unit/sqarb`` case
       against a cycle model
   * - S13
     - With TAG_QUOTA of the online functions summing past NUM_TAGS, a VF
       that parks its whole quota behind a withheld CQ head can take every
       shared tag, and the other functions stop.
     - medium
     - A firmware rule: for isolation the quotas of the online functions
       must sum to at most NUM_TAGS less the admin and urgent reserves.
       The hardware does not check it, because a quota is allowed to
       change at any time.
     - top-level ``sriov_cq_withheld`` (a VF parked at its quota while the
       PF runs 4 KiB reads)
   * - S14
     - The plan did not say whose CFS a host error response sets once
       every function has its own CSTS.
     - medium
     - The owner's: the SQ's owner for an SQE fetch, the CQ's owner for a
       CQE write, the message's function for an MSI-X write. The event
       carries that function and no other function is touched.
     - top-level ``sriov_host_err``
   * - S15
     - A VF that floods its SQs with commands to an unattached namespace
       sends them all to the mailbox, which fills and holds up the
       firmware commands of every function.
     - medium
     - None in the design. Such commands must reach firmware, so the
       mailbox cannot refuse them. Firmware must drain the mailbox without
       waiting, as in the release, and the case is kept as a weakness.
     - none
   * - S16
     - A VF enable that arrived during the PF's controller reset drain was
       served against pairs that the drain was about to clear, and a VF's
       CFS, once set, could be cleared only by ``rst_n``.
     - low
     - VF enables that rise during the drain are held until it ends. A
       VF's CFS clears when it writes CC.EN = 0 while its RDY is 0.
     - ``dv/unit/ctl`` case
   * - S17
     - A TAG_QUOTA written below the function's count made quota - count
       wrap, which showed room, and a VF with a quota of R or less was
       enabled with I/O SQs that could never be fetched.
     - low
     - Every room compare saturates, so a quota below the count shows no
       room. A VF enable requires TAG_QUOTA > R and otherwise sets CFS.
     - ``dv/unit/tags`` and ``dv/unit/ctl`` cases
   * - S18
     - The vector owner flops were missing from the list of what a
       controller reset keeps, the burst of a VF's SQ was unstated, and the
       reason given for a vector moved with a message in the host write
       path was wrong (a moved vector need not belong to a disabled
       function).
     - low
     - The owner flops are listed with what survives a controller reset, a
       VF's SQ bursts use the PF's Arbitration Burst, and the outcome in
       Requests that meet gives the right reason.
     - none, the change is to the text only
   * - S19
     - An FLR of a VF with rung but unfetched SQEs kept its SQ in the work
       register of nd_sqarb, since the work bit falls only when the SQ is
       disabled in the clear step, so ``sqarb_func_busy`` never fell and the
       reset never ended.
     - high
     - The stop bit of the owner is ANDed into the work register, and
       ``sqarb_func_busy`` is taken from the masked work.
     - ``dv/unit/sqarb`` stop phase; top-level ``flr_unfetched``
   * - S20
     - CQEs parked on a CQ whose host withholds the head were freed only by a
       replay, which needs a head doorbell, and nd_cq had no CQ owner to find
       them by function, so the FLR of that VF never ended.
     - high
     - nd_cq takes the CQ owners from owner flops of nd_qctx and marks every CQ
       with parked tags whose owner is stopped, so the parked tags are freed as
       under a discard.
     - ``dv/unit/cq`` parked stop case; top-level ``flr_parked``
   * - S21
     - An admin SQE of the VF still in the fetch buffer behind a full mailbox
       reached firmware after it had posted what it held and cleared its
       FW_FUNC_RST bit, and an Asynchronous Event Request kept there held a tag
       of the VF for good.
     - high
     - nd_tags drops SQEs of a stopped function at decode, so none reaches the
       mailbox or the back end after the stop; firmware also posts whatever of
       the function reaches the mailbox while RIP is set.
     - ``dv/unit/tags`` stop phase; top-level ``flr_mailbox``
   * - S22
     - A 64 KiB Write of the VF that had read 8 KiB when the stop rose had its
       other 56 KiB turned into bucket segments with no abort, so the H2D
       packet ended at full length and the back end would commit filler data.
     - high
     - nd_rdma treats a job of a stopped function as one whose tag has its
       abort mark, so its packet ends with ``h2d_tuser``; undispatched Writes
       are dropped at decode (S21).
     - ``dv/unit/rdma`` cut Write case; top-level ``flr_writes`` (the back end
       model checks the H2D packets of the stopped VF)
   * - S23
     - A FW_FUNC_RESET taken in the cycle the VF's enable was picked let the
       admin pair load land after the clear step's disable, so the pair stayed
       with the VF and its next enable failed.
     - medium
     - No enable of the VF in service is one of the wait conditions, from its
       pick to its RDY or CFS.
     - ``dv/unit/ctl`` sweep of the reset over the enable cycles
   * - S24
     - The design disabled the CQs of the pairs that the function owned by the
       SQ owner flops, so a CQ created without its SQ survived the FLR and its
       vector's bound bit blocked later range writes.
     - medium
     - nd_qctx keeps owner flops for CQs too and disables each SQ and CQ by its
       own owner.
     - ``dv/unit/qctx`` lone CQ case; top-level ``flr_mid_traffic``
   * - S25
     - Causes merged "up to c1" in the design but "while the reset runs" in the
       interface, a cause taken in c0 or c1 missed its clear payload, and the
       level cause CC.EN 0 with RDY 1 stayed true through the clear steps,
       starting a second reset.
     - medium
     - The payload is latched at the pick (c0), a cause taken before it is
       merged and a later one starts a new reset after c6, and the level cause
       is not taken while the VF is in reset. CFS clears with an FLR in the
       reset and is set for a FW_FUNC_RESET without FLR with CC.EN 1.
     - ``dv/unit/ctl`` sweep of a second cause over the clear steps
   * - S26
     - A CC.EN rise during the VF's own reset, while RDY was still 1, was
       "stored only" by the enable rules but "kept" by the reset rules.
     - medium
     - A rise while a reset of the VF runs is kept pending and served after the
       reset. "Stored only" is for a rise while RDY is 1 and no reset runs.
     - ``dv/unit/ctl`` case; top-level ``vf_ccen_clear`` and
       ``sriov_vf_reload``
   * - S27
     - FW_FUNC_RESET could not take a VF offline: the reset ended with CFS, but
       ONLINE stayed 1 and could not be written while the guest kept CC.EN at
       1, so the guest could enable the VF again.
     - medium
     - A FW_FUNC_RESET clears ONLINE of the VF in its clear step.
     - top-level ``fw_func_reset``
   * - S28
     - The text claimed that a reset never waits on another function's host.
       H2D packets go out in dispatch order and SQE fetch slots return in ring
       order, so a VF's reset can wait behind the PF's slow host reads.
     - medium
     - The claim is narrowed to another function's CQ, doorbells and reset, and
       the shared streams are named.
     - none, the change is to the text only
   * - S29
     - A list read of the VF on the host when its walk finished on bucket
       segments left the tag free and FLR done raised with the read still out,
       so a completion dropped by the PCIe controller after the FLR would lose
       the list read ID for good.
     - medium
     - ``ptrwalk_func_busy`` (list, prefetch and first-line reads outstanding)
       is one of the wait conditions.
     - ``dv/unit/ptrwalk`` stop phase; top-level ``flr_lists``
   * - S30
     - FRST is bit 8, but the design said FW_IRQ_STATUS and FW_IRQ_ENABLE are 8
       bits wide, so FRST could not be enabled and ``fw_irq`` would never
       report a VF reset.
     - high
     - The two registers are 9 bits wide and FRST is the OR of FW_FUNC_RST.
     - ``dv/unit/regs`` FRST case; top-level ``fw_func_reset``
   * - S31
     - Text gaps: the cycle a reset is taken, when FW_FUNC_RST sets, when BAR0
       writes start to drop, the stop rule at the host port, a W1C clear
       meeting a set, events for dropped doorbells and SQE reads, two different
       FLR port rows, NUM_VF = 0, ``ctl_clear`` and the reset state, and the
       pending scan of nd_irq for a stopped vector.
     - low
     - Each is given once. A cause in x is taken in x + 1, the stop starts in x
       + 2, no AR or AW of the VF is presented after x + 6, BAR0 writes drop
       from x + 3, a set wins, no events, one FLR row, nothing is built at
       NUM_VF = 0, ``ctl_clear`` leaves the reset state alone, and the stop bit
       is part of the vector masks, so the pending scan skips a stopped vector.
     - ``nd_flr_chk`` on every function reset test; ``dv/unit/regs`` stop cases
