ksv_regs design notes
=====================

``ksv_regs`` is the APB4 subordinate of the block. It holds the staging
descriptor, the four modulus contexts, the job and completion queues, the
interrupt causes and the performance counters, and it sequences jobs. The
register map is in ``regs/ksv_regs.csv``. The RTL is written by hand from
that table, and the offsets and field positions it uses are typed into
``rtl/ksv_regs_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - file
     - contents
   * - ``ksv_regs.sv``
     - APB decode, staging descriptor, contexts, job queue, completion
       queue, interrupts and read data
   * - ``ksv_regs_seq.sv``
     - job start, kill row, end detection and the completion record
   * - ``ksv_regs_perf.sv``
     - the nine 64-bit counters and their HI shadows
   * - ``ksv_regs_pkg.sv``
     - offsets, field positions and the completion record type

APB access
----------

We decode the address and act in the setup cycle (``PSEL`` high,
``PENABLE`` low). Writes, pushes, pops and the LO shadow capture all happen
there, and ``PRDATA`` and ``PSLVERR`` are registered for the access phase.
``PREADY`` is tied high. The host must therefore hold ``PADDR``, ``PWRITE``,
``PWDATA`` and ``PSTRB`` from the setup cycle on, as APB4 requires, and an
assertion checks it. A read returns the register value of the setup cycle.

- ``PADDR[1:0]`` are ignored, so the word is selected by ``PADDR[11:2]``.
- An address that holds no register gives PSLVERR on a read and a write,
  whatever ``PSTRB`` is. So does a write to an RO register.
- The refusals that depend on state (push to a full job queue, push of a
  context at or above ``NumContexts``, pop of an empty completion queue,
  write to a named context) are only raised when ``PSTRB`` is not 0. A
  write with ``PSTRB`` = 0 is a no-op without an error.
- ``JOB_PUSH`` and ``CMP_POP`` act on any write with a nonzero ``PSTRB``.
  ``CTRL``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` keep their fields in byte 0,
  so they need ``PSTRB[0]``.
- A W1C clear and a new cause in the same cycle leave the cause set.

Job queue and contexts
----------------------

The job queue keeps its 618-bit descriptors in a ``ksv_ram_1r1w`` of
``Cfg.JobDepth`` entries, because the array is over 4,096 bits. Each slot
also has a valid bit and the context number in flops. A context is named
when a valid slot or the running job names it, and a write to a named
context is refused. The staged context field has two bits whatever
``Cfg.NumContexts`` is, so a push whose context is at or above
``NumContexts`` is refused. Without that check the slot would keep only the
low bits of the number, and the job would run on another context. At four
contexts the compare is constant. ``CTRL.FLUSH`` clears every valid bit, so a flushed job
stops naming its context at once. A job taken in or before the setup cycle
of the flush is not flushed. When it is taken in that cycle, the write
pointer is set past its slot.

The completion queue is a ``ksv_fifo`` of ``Cfg.JobDepth`` records (86 bits
each). ``CMP_INFO``, ``CMP_ROW`` and ``CMP_CHECK_ROW`` read 0 while it is
empty.

Job sequencing
--------------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - state
     - action
   * - Idle
     - A job is taken when ``CTRL.ENABLE`` is set, the job queue is not
       empty and the completion queue is not full. The head descriptor is
       read from the RAM and the slot is freed.
   * - Fetch
     - The descriptor and its context are loaded into the job register.
       ``kill_row`` is set to ``num_rows``, the error record and the
       counters are cleared.
   * - Setup
     - ``job_o`` holds the new job for one cycle before the start pulse.
   * - Start
     - ``job_start_o`` is high for one cycle.
   * - Run
     - Error reports update ``kill_row``. The end condition is checked.
   * - Done
     - The completion record is pushed and the interrupt causes are set.

The end condition is ``head >= kill_row`` with all five idle inputs high in
two consecutive samples. The idle inputs and ``acc_head_i`` are sampled into
flops, and the check only uses samples taken after the Start cycle, so the
sequencer can write the record of a job four cycles after its start pulse at
the earliest. The completion queue cannot overflow, because a job is taken
only while the completion queue has room and nothing else writes records.

Abort
-----

An abort write carries the job id in ``CTRL.ABORT_JOB``. A byte of the id
whose ``PSTRB`` bit is clear is taken as 0, and the field always reads 0.
The id is compared in the setup cycle of the write, against the job that
holds the sequencer in that cycle. In Fetch that job is still at the output
of the queue RAM, so the compare uses the RAM output there and the job
register in the later states. An abort that names another job, or comes
with no job, is dropped at once and leaves nothing behind.

- A matching abort in Run gives a one-cycle ``abort_o`` from a flop in the
  next cycle.
- A matching abort in Fetch, Setup or Start is held and sent in the first
  Run cycle, because ``ksv_acc`` clears its state on ``job_start``.
- A matching abort in the Run cycle that detects the end, or in Done, is
  dropped. The end condition already holds there, so every row below
  ``kill_row`` has been released and the report would be ignored.
- A write of ``ENABLE`` and ``ABORT`` together does not abort the job that
  this write lets the sequencer take, because the sequencer is still in Idle
  in the setup cycle of the write.

Because ``abort_o`` is only raised in Run and only from a Run cycle without
the end condition, the pulse always lands in the job it was compared
against. ``ksv_acc`` reports the first row that ``ksv_out`` has not taken.
Its report reaches ``kill_row`` before the job can end, because the
unreleased row keeps either ``head`` below ``kill_row`` or ``ksv_acc``
busy.

Kill row
--------

The four error inputs are registered, and in the next cycle all pairs are
compared at once. The winner is the valid report with the lowest row that
is also strictly below the current ``kill_row``. Equal rows in one cycle go
to the lower unit index (struct, coef, gather, acc). ``kill_row_o`` is the
flop itself and changes two rising edges after the report cycle. A report at
or above ``num_rows`` is ignored. The record takes the cause of the winning
report. Its ``CHECK_EN`` is the job's ``check_en`` and ``Cfg.SatChecker``,
and ``CHECK_ROW`` is 0 unless ``CHECK_FAIL`` is set.

Performance counters
--------------------

The counters are cleared in the Fetch cycle and count in the Start, Run and
Done cycles, so ``CYCLES`` is the number of cycles from the start pulse to
the record write, both included. In the lite build the three witness-cache
counters are held at 0. A read of a LO word copies the HI half of the same
cycle into the counter's shadow. The next HI read of that counter returns
the shadow and clears it, and a HI read without a preceding LO read returns
the live value.

Verification
------------

``dv/unit/ksv_regs`` runs the generated sweep against the RTL in both
builds, then directed cases written from the interface specification with
the other units mocked by the testbench. The sweep comes from the same
register table as the header and the register map, so it would agree with
a wrong row of the table. The directed cases are written from the prose of
the specification to catch such a row, as "The Specification Is Data"
advises (section "The Trap: The Test That Agrees with the Design").

The cases are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - case
     - checks
   * - ``sweep``
     - reset values of every register, PSLVERR and data 0 on every hole,
       hole writes refused and changing nothing
   * - ``access``
     - byte strobes, ``PSTRB`` = 0, unused bits, RO refusals, WO reads
   * - ``push_full``
     - eight pushes, a refused ninth, descriptors and contexts at the start
       pulse
   * - ``context``
     - refusal while queued and while running, release after the record
       and after a flush
   * - ``context_range``
     - pushes naming every context 0 to 3, refused with PSLVERR at and above
       ``NumContexts`` without a queue entry, a named context or a record,
       and accepted below it, each job started with its own context
   * - ``abort``
     - abort with no job, naming another job, with the id bytes or the
       ``ABORT`` byte strobed off, while running, in the Setup cycle (the
       write right after the push to an idle engine), together with the
       ``ENABLE`` write that lets the job be taken, after the last
       row (ignored), below an earlier error, and an abort of job 27 written
       in each of 34 cycles around its end and the start pulse of job 28,
       which never reaches job 28
   * - ``flush``
     - queued jobs removed, the running job finishes, queue usable again
   * - ``flush_edge``
     - a flush written in each cycle from 20 before to 6 after the record of
       the running job, with one job queued and only ``DONE`` enabled. The
       record is written once in its cycle, ``DONE`` is set and ``irq_o``
       rises two cycles after the record cycle. The queued job is removed
       up to the record cycle and runs from its pop cycle on, and a later
       job always runs. A ``STATUS`` read set up in the cycle after a record
       is the first to show it, and ``irq_o`` is high in its access phase
   * - ``cmp_full``
     - no start pulse with eight records pending, one start pulse per pop
   * - ``zero_rows``
     - N = 0 completes within 12 cycles with status OK
   * - ``irq``
     - each cause, masking, W1C, ``PSTRB`` = 0 on W1C, lite build
   * - ``kill``
     - minimum of simultaneous reports, same-row priority, ignored higher
       and out-of-range reports, error at row 0
   * - ``enable``
     - ``ENABLE`` cleared during a job
   * - ``perf``
     - event counts, hold after the job, LO/HI shadow across a carry
       (forced counter value)
   * - ``perf_walk``
     - one event input at a time moves its own counter and no other
   * - ``random_queue``
     - 300 random pushes, flushes, context writes and status reads with
       ``ENABLE`` clear, checked against a queue model, with drains that
       check the records in push order
   * - ``reset``
     - reset with jobs queued and running, then the generated reset-value
       check and a normal job

The mocks release rows in order and go idle, so the cases do not cover the
real units' timing. That is left to the top-level tests.

Built with ``TB_LAYOUT``, the testbench places ``ksv_regs_pnr``
(``NumContexts`` 2) and runs thirteen of the cases (the ``regs_layout_``
tests) on contexts 0 and 1, where ``regs_layout_context_range`` also pushes
jobs naming contexts 2 and 3. Its sweep takes the reset values of the table,
except that ``CAPS.NUM_CONTEXTS`` reads 2 and the registers of contexts 2
and 3 answer every read and write as holes.
