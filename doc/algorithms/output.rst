Output
======

``ag_out`` turns the guarded NRZ decisions of the detector into NRZI bits
and presents them on the AXI4-Stream master, four bits per beat. The
channel cannot stop, so a beat that finds no room is dropped and counted,
and the next beat that is kept says how many were lost. The sideband layout
is given in the interface specification (section "Beat sideband").

A beat *arrives* in a cycle in which ``vit_valid`` and ``regs_enable`` are
both high, and it enters ``ag_out`` at the edge that ends that cycle. Every
arriving beat is either kept or dropped at that edge.

NRZI conversion
---------------

With *a(k)* the NRZ decision of channel instant *k* and bit 0 of
``vit_bits`` the earliest of a word, the NRZI bit is

.. math::

   b(k) = a(k) \oplus a(k-1)

and the NRZ decision before the first of a run is zero. The conversion
runs on every arriving beat, kept or dropped, so the first beat after a
gap is converted against the last bit of the dropped beat before it. The
four NRZI bits go to ``tdata`` [3:0], bit 0 earliest, and ``tdata`` [7:4]
is zero.

Sideband of an arriving beat
----------------------------

- DEFECT is ``vit_defect`` of the arriving word.
- NOLOCK is the inverse of ``tr_phase_lock`` in the cycle in which the beat
  arrives.
- COMMIT is ``vit_marker`` of the arriving word, or a COMMIT carried over
  from a dropped beat (below).
- GAP and COUNT are those of the drops since the last kept beat.

Drop policy
-----------

A queue of *Q* beats sits behind the presented beat, with *Q = 0* in
variant S and *Q* = ``AG_OUT_FIFO_DEPTH`` (4) in variant A. At each edge,
in this order:

#. If the presented beat was accepted in the cycle before the edge
   (``tvalid`` and ``tready`` high), it leaves, and the head of the queue,
   if any, becomes the presented beat.
#. An arriving beat is kept if no beat is presented now, or if the queue
   holds fewer than *Q* beats. A kept beat becomes the presented beat if
   there is none, else it joins the tail of the queue.
#. Otherwise the arriving beat is dropped.

A kept beat takes the gap state with it. If beats were dropped since the
previous kept beat, it gets GAP set and COUNT equal to their number,
saturated at 255, and if any of them carried COMMIT it gets COMMIT set.
The gap state is then cleared. DEFECT and NOLOCK of a dropped beat are
lost.

In variant S a beat arrives in every cycle of a run. A beat that arrives
while the presented beat is accepted replaces it at once, so with ``tready``
high every beat is presented one cycle after it arrives. While the
presented beat waits for ``tready``, every arriving beat is dropped. The
beat presented after the handshake is the one arriving in the handshake
cycle, with GAP and COUNT, and the stream is back on its fixed schedule.

In variant A the queue absorbs a stall of up to four beats, and beats are
dropped only while it is full.

Status pulses
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - High in a cycle in which
   * - ``out_drop``
     - an arriving beat is dropped at the edge that ends the cycle
   * - ``out_marker_done``
     - an arriving beat carries ``vit_marker``, kept or dropped

``ag_regs`` counts ``out_drop`` in CNT_DROP and clears COMMIT_STATUS.PENDING
on ``out_marker_done``, at the edge that ends the cycle.

Latency
-------

``AG_LAT_OUT`` is one cycle. A beat that is kept into an empty presented
slot is on ``m_axis`` from the edge at which it enters.

Disable
-------

``regs_enable`` is the CTRL.ENABLE register, seen at the ports as
``adc_en``. At every edge that ends a cycle with ``regs_enable`` low,
``ag_out`` clears the queue, the gap state (COUNT and a carried COMMIT) and
the NRZ decision used for the next conversion. Queued beats are discarded
without being counted as drops, because they belong to a run that has
ended. The write that clears ENABLE takes effect at its own edge, so the
clear acts one edge later, at the first edge at which ``adc_en`` is already
low. A beat arriving in the cycle of the write is still kept or dropped as
usual, and the last beat of a run is the beat presented in the cycle after
the write.

The presented beat is not cleared. AXI4-Stream forbids withdrawing
``tvalid``, so a presented beat that has not been accepted stays
presented, with ``tdata`` and ``tuser`` unchanged, until it is accepted.
This holds across a new enable. Beats of the new run then meet a held beat
exactly as in any other stall: in variant S they are dropped and counted
until the handshake, and in variant A they fill the queue. Only ``rst_n``
drops ``tvalid`` without a handshake.
