Read issuer and intake
======================

The read issuer (``erf_read_issue``) turns read groups from the flow sequencer into descriptors on ``m_rd``, and the intake
(``erf_intake``) checks the responses on ``s_rdat`` and passes their beats to the soft assembler. The two share the tag
table, which lives in the issuer. The intake reads it through a lookup port and hands tags and channel credit back through
a release port. Signals to other units are those of the unit interface page. This page describes how the two work inside.

Read issuer
-----------

Pending groups
~~~~~~~~~~~~~~

Every context holds at most one pending read group in flops: the group's fields as posted on ``rg_*``, the index of the
next read and the number of reads left. A new group for a context replaces whatever was there. A group whose generation
no longer equals the context's ``ctx_gen`` is dropped the next cycle, which is how an early exit cancels the reads not yet
issued. The group is expanded one read at a time. Read ``i`` of a series takes these offsets:

.. list-table::
   :header-rows: 1

   * - series
     - offsets of read ``i``
   * - 0, single
     - the center offsets
   * - 1, soft
     - every slot moved by ``delta * k``, ``k`` = 0, +1, -1, +2, -2, +3, -3 for ``i`` = 0 to 6
   * - 2, sweep
     - slot 0 moved by ``delta * (i - 8)``, the other slots at the center

``rg_delta`` is signed for a soft series and unsigned (the sweep step) for a sweep series. Every moved offset saturates
to -128 and 127, so a wide soft series at the edge of the range reads at the edge several times rather than wrapping.

Arbitration
~~~~~~~~~~~

A context requests the arbiter (the common round-robin arbiter over ``CONTEXTS`` requesters) when its group is live and
either

* its budget is spent (``reads_used`` equals the budget from ``job_start``), in which case the grant cuts the group and
  raises ``budget_cut`` two cycles later, or
* the channel of its next read has credit, a tag is on offer and a descriptor slot is free, in which case the grant
  issues the read.

Because only the context's own channel enters its request, a capped channel holds back only the contexts that read on it.
A context is not granted in a cycle in which its ``rg_valid`` or ``job_start_valid`` arrives. Nothing is granted in the
cycle after a grant, so the descriptor stream carries at most one read every two cycles, which is also what its two beats
need.

Stop on an abnormal response
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a live page read ends short, long or with a fail status (``tag_release_abnormal``), the context issues no further
read of its group. The flow cancels the step only after the read-done event, so without the stop the credit returned by
the release would be spent on a read the flow is about to throw away. Stripe member reads are left out, because the
partner read of a member pair is still wanted.

The stop arrives late in the release cycle, so it does not enter the requests. It takes effect in two places:

* the group is dropped at the end of the release cycle, so from the next cycle on the context no longer requests,
* a grant that the context wins in the release cycle itself is dropped one cycle later at select, where the stop comes
  from a register (``stop_valid_reg``, ``stop_ctx_reg``). Such a grant takes no tag and no channel credit, sends no
  descriptor and raises no ``budget_cut``. It adds nothing to ``reads_used`` or to the context's outstanding count, and
  its descriptor slot is given back at select.

So no read and no budget cut of the context is granted from the release cycle on, exactly as if the stop had masked the
request. The only trace of a dropped grant is the cycle it takes. The arbiter moves past the context as for any grant,
and nothing is granted in the cycle after it, so another context that would have had the release cycle is granted
two cycles later. A group posted with ``rg_valid`` in the release cycle is newer than the response and is kept.

For example, take a context with spare credit on its channel, six reads in its group and reads 0 to 2 granted, whose
read 0 ends short in cycle ``t`` while the context wins its next grant:

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - t - 2
     - grant of read 2
   * - t
     - grant of read 3, release of read 0 with ``tag_release_abnormal``. The group is dropped at the end of the cycle.
   * - t + 1
     - read 3 is dropped at select, and ``reads_used`` stays at 3
   * - t + 2
     - address beat of read 2, the last read of the group on ``m_rd``

Tags and the tag table
~~~~~~~~~~~~~~~~~~~~~~

The pool has 64 tags. Each tag has a busy bit and a quarantine bit (never both set) and a table entry:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - use
   * - context
     - ``CTX_W``
     - rd_done, fa beats, outstanding count
   * - generation
     - 8
     - generation check on every beat
   * - buffer
     - 2
     - ``fa_buf``
   * - kind
     - 1
     - only page reads are classified
   * - fold mode
     - 2
     - ``fa_fold``, ``rd_done_fold``; sweep beats are not passed on
   * - read index
     - 5
     - ``rd_done_index``
   * - own page
     - 1
     - erased and all-zero classification
   * - channel
     - 4
     - channel credit returned with the tag

Tags are handed out from a free mask, a register of the tags that are neither busy nor quarantined. Every cycle it is
written from the busy and quarantine bits, less the tag going busy in that cycle and, in any cycle that can grant, less the
tag on offer. The lowest tag of the mask is found by a two-level search over groups of eight and registered as the tag on
offer. Both the mask and the search start from flops, so neither sits on the arbitration path, and a tag that was just
granted is never offered again before its busy bit is set.

The mask costs a cycle of latency. A released tag can be granted three cycles after its release, and a tag on offer that no
grant takes returns to the mask a cycle later. While a single tag is free it is therefore on offer in two cycles out of
four. Which tag a read gets is not part of the interface.

Quarantine
~~~~~~~~~~

``rst`` without ``rst_por`` sets all 64 quarantine bits, and ``rst`` with ``rst_por`` clears them. A quarantined tag is
never handed out. Its bit is cleared in any of these cases:

* a response with the tag ends (the intake releases it as a quarantined tag),
* the quarantine timer reaches ``quarantine_time``, which clears every bit,
* ``quar_clear`` is pulsed, which clears every bit.

The timer counts from 0 in the first cycle after ``rst`` is released, so with ``QUARANTINE`` at ``Q`` the bits clear at the
end of cycle ``Q`` after release and ``quarantine_active`` (the OR of all bits) is low from cycle ``Q + 1``. Busy bits, the
channel counts and the pending groups are simply reset, because the reads they describe are now covered by the
quarantine.

Intake
------

The intake takes a beat every cycle from the first cycle after reset (``s_rdat_tready`` is ``!rst``, so this is one of the
few outputs with a path from an input). There is no ready toward the soft assembler or the flow sequencer, so nothing in the
intake can stall. A beat passes these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - input register. Framing (first beat, beat index) is tracked on the accepted stream.
   * - S1
     - the first beat's tag is looked up in the tag table at the end of S0 and the entry is held for the whole
       response. Beat checks, generation check, release of the tag at the last beat.
   * - S2
     - ``fa_*`` beat out. Popcount of 16-bit groups.
   * - S3
     - sum of the groups (0 to 128 per beat).
   * - S4
     - ones of the response accumulated. Erased and all-zero compare.
   * - S5
     - ``rd_done`` event.

A read-done event therefore follows the release of the tag by four cycles, and the last beat of a response by six.

Tag lookup
~~~~~~~~~~

The lookup reads the issuer's flops directly, so its result is the state at the start of the cycle. The release of the
response that ends in S1 in the same cycle is applied to the lookup in the intake, so a response that begins the cycle after
the previous one ended already sees that tag free. Collisions with the issuer are resolved as follows:

.. list-table::
   :header-rows: 1

   * - same cycle
     - outcome
   * - lookup and the issuer writing the entry of a new read
     - the lookup sees the tag free, so the response is dropped with ``STALE_TAG``. Such a response arrived before its
       descriptor, which only a faulty sequencer can do.
   * - lookup and the quarantine timer or ``quar_clear``
     - the lookup sees the tag quarantined, so the response is dropped and counted as a quarantined one
   * - lookup and the release of the same tag by the response ending
     - the lookup sees the tag free, so a duplicate response is dropped with ``STALE_TAG``
   * - release and a new grant
     - never the same tag, because the search only offers tags that were free two cycles earlier

Response checks
~~~~~~~~~~~~~~~

Tag and status come from the first beat. With ``B`` = N / 128 beats in a page:

.. list-table::
   :header-rows: 1

   * - response
     - ``rd_done_status``
     - beats to the soft assembler
   * - status OK, ``TLAST`` on beat ``B - 1``
     - OK, or erased or all-zero for an own-page page read
     - every beat
   * - status OK, ``TLAST`` before beat ``B - 1``
     - short
     - every beat
   * - status OK, no ``TLAST`` on beat ``B - 1``
     - long
     - beats 0 to ``B - 1``, the rest are dropped until ``TLAST``
   * - status fail, ``TLAST`` on the first beat
     - fail
     - none
   * - status fail, more beats
     - long
     - none

Any status other than 0 counts as fail. The ones count covers the beats passed on (at most ``B``) of a response with an OK
status and is 0 for a fail status. It is reported for every read and is the sweep sample for a level sense. Only a good
page read whose tag entry has the own-page flag is classified: erased when ``ones + ERASED_LIMIT > N`` (fewer zeros than the
limit), otherwise all-zero when ``ones < ZERO_LIMIT``. Erased wins when both hold. Beats of a sweep read are not passed to
the soft assembler, because a sweep holds no soft buffer.

The intake raises one error cause, ``STALE_TAG`` on ``err_stale_tag``, in the cycle after the first beat of a response
whose tag is free or quarantined reaches S1. The status of a live response is not counted here. The flow sequencer
counts it and raises ``SHORT``, ``LONG`` or ``FAIL_STATUS`` when its engine takes the read-done event, because the step
that issued the read can end while the event waits in its queue, and then the event is dropped as stale.

Stale responses and the generation check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every beat in S1 compares the entry's generation with ``ctx_gen`` of the entry's context. From the first beat that
fails, every later beat of the response is dropped as well, and the response ends without a read-done event. Its tag and
channel credit are still released at ``TLAST``, and ``rsp_drop_valid`` is high in the next cycle. The soft assembler
checks ``fa_gen`` again before it writes, which covers the cycle between S1 and its write.

For example, take a page response whose beat ``k`` is accepted in cycle ``k`` and whose context moves to a new generation
with the clock edge that starts cycle 20:

.. list-table::
   :header-rows: 1

   * - cycle
     - beat in S1
     - ``ctx_gen`` seen
     - result
   * - 19
     - 17
     - old
     - passed, ``fa_valid`` in cycle 20
   * - 20
     - 18
     - new
     - dropped, the response is now stale
   * - 21 to ``B + 1``
     - 19 to ``B - 1``
     - new
     - dropped, ``TLAST`` releases the tag, no read-done event

A response whose tag is free or quarantined is dropped whole. At its end a quarantined tag leaves quarantine. A free tag
stays free.

Internal interface
------------------

These signals connect ``erf_intake`` to ``erf_read_issue`` and go no further.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``tag_lookup_tag``
     - intake to issuer
     - 6
     - tag of the beat in S0
   * - ``tag_lookup_busy``, ``tag_lookup_quarantined``
     - issuer to intake
     - 1 each
     - tag state, combinational from ``tag_lookup_tag``
   * - ``tag_lookup_ctx``, ``_gen``, ``_buf``, ``_kind``, ``_fold``, ``_index``, ``_own_page``, ``_chan``
     - issuer to intake
     - as the entry
     - tag table entry
   * - ``tag_release_valid``
     - intake to issuer
     - 1
     - a response with a busy or quarantined tag ends
   * - ``tag_release_tag``
     - intake to issuer
     - 6
     - its tag
   * - ``tag_release_busy``
     - intake to issuer
     - 1
     - 1: free the tag and return the credit of ``tag_release_chan`` and the count of ``tag_release_ctx``. 0: end the
       tag's quarantine.
   * - ``tag_release_ctx``, ``tag_release_chan``
     - intake to issuer
     - ``CTX_W``, 4
     - from the entry held for the response
   * - ``tag_release_abnormal``
     - intake to issuer
     - 1
     - the live response of a page read (not a stripe member) ended short, long or with a fail status

Checkers
--------

``erf_io_issue_checker`` and ``erf_io_intake_checker`` are bound to every instance. They check that descriptor beats
pair up with matching tags and are held under backpressure, that grants are at least two cycles apart, that a tag is
never issued while busy or quarantined and never sent twice without a release, that outstanding reads per channel stay
below the cap in force at their grant, that ``reads_used`` stays within the budget, that all tags are quarantined after
``rst`` and none after ``rst_por``, that ``s_rdat_tready`` is high exactly outside reset, that a read-done event follows
every live release four cycles later (and no other), that every other response end gives ``rsp_drop_valid`` one cycle
later, that stale-tag pulses pair one for one with responses of a free or quarantined tag, and that no beat of a stale
generation reaches the soft assembler. For the stop, the issuer's checker keeps its own record of the stopped contexts
and checks that none of them issues or cuts a read until its next group, that ``reads_used`` does not move with the
stop, and that the descriptor slot count equals the grants, builds and queued descriptors in flight.
``erf_io_issue_credit_checker``, also bound to the issuer, checks that every channel's count equals the number of busy
tags on that channel and, while no ``CAP`` has changed since reset, stays within the channel's cap.
