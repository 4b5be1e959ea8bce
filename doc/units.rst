Unit boundaries
===============

Each tile holds one ``lny_router``. Inside it the units meet on the
signals below. All of them run on the core clock ``clk_i`` with the
active-low asynchronous reset ``rst_ni`` unless a row says otherwise.
Types come from ``lny_pkg``.

Router and link
---------------

One ``lny_link`` serves each mesh port (N, E, S, W). It contains the
``lny_meso`` crossing and pad of its inbound direction.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - type
     - meaning
   * - ``tx_valid_i``, ``tx_flit_i``
     - router to link
     - ``logic``, ``flit_t``
     - a flit leaving the router output boundary
   * - ``tx_ready_o``
     - link to router
     - ``logic``
     - registered. While it is low the switch allocator grants no new
       flit to this output. The link absorbs the two flits that can
       already be in the allocate and traverse stages when it falls.
   * - ``credit_i``
     - router to link
     - ``credit_t``
     - a slot freed in this port's input buffer, to be sent upstream
       (at most one per cycle)
   * - ``credit_o``
     - link to router
     - ``credit_t``
     - a credit received from downstream for this output
   * - ``rx_valid_o``, ``rx_flit_o``
     - link to router
     - ``logic``, ``flit_t``
     - a flit at the router input boundary, exactly L cycles after it
       crossed the upstream output boundary
   * - ``occupancy_i``
     - router to link
     - ``vc_occupancy_t``
     - per-VC occupancy of this port's input buffer, sent upstream in
       the credit reload message
   * - ``reload_o``, ``reload_occupancy_o``
     - link to router
     - ``logic``, ``vc_occupancy_t``
     - downstream occupancy received after a link-down and retrain.
       The allocator loads its credit counters for this output from it.
   * - ``link_up_o``
     - link to router
     - ``logic``
     - the link carries traffic
   * - ``event_o``
     - link to configuration
     - ``log_event_t``
     - link-down, retrain and error events for the log and counters

While a link is down, ``tx_ready_o`` stays high and the link accepts
and discards every flit, returning its credit on ``credit_o``, so a
packet cut by the link-down drains out of the router. The downstream
end closes every open packet with a poisoned tail (head and tail both
set on a best-effort VC inside an open packet).

Router and network interface
----------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - type
     - meaning
   * - ``inject_valid``, ``inject_flit``
     - NI to router
     - ``logic``, ``flit_t``
     - a flit entering the local input port. The NI picks the VC from
       its credits. The router fills the route of a head flit from its
       own table in one extra cycle before the local input boundary.
   * - ``inject_credit``
     - router to NI
     - ``credit_t``
     - a slot freed in the local input buffer
   * - ``eject_valid``, ``eject_flit``
     - router to NI
     - ``logic``, ``flit_t``
     - a flit leaving the local output
   * - ``eject_credit``
     - NI to router
     - ``credit_t``
     - an ejection buffer credit, given as a slot is freed (on arrival for
       up to two flits of the request escape VC, see :doc:`router`)
   * - ``guard_error_valid``, ``guard_error_head``, ``guard_error_ready``
     - router to NI
     - ``logic``, ``head_t``, ``logic``
     - the head of a request dropped by ``lny_guard``, to be answered
       with an error response to its source
   * - ``epoch``
     - time base to NI
     - ``logic``
     - epoch stamped on new packets

Switch input
------------

Each input port of ``lny_switch`` has one ``lny_in``, which keeps the
packet state of every VC, runs the input stage and forms the allocation
requests. It contains ``lny_in_buffer`` (the flit RAM with its free list,
slot arrays and per-VC queues), ``lny_guard`` and ``lny_in_choice`` (the
guard and the output choice for every candidate head). The buffer takes a
pop one cycle after the switch grant, and in that cycle ``lny_in`` already
serves the VC's next flit from its second entry. The entry and routing
field types are ``lny_in``'s own and reach the buffer as type parameters.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - type
     - meaning
   * - ``in_valid_i``, ``in_flit_i``, ``in_cancel_i``
     - input port to buffer
     - ``logic``, ``flit_t``, ``logic``
     - the arriving flit. One cancelled late in the cycle (taken by the
       scheduled bypass) is not stored.
   * - ``arrive_meta_i``
     - ``lny_in`` to buffer
     - ``meta_t``
     - the routing fields of the arriving flit, read as a head
   * - ``read_enable_i``, ``read_slot_i``
     - ``lny_in`` to buffer
     - ``logic``, slot index
     - the RAM read of the picked flit, in the allocate stage
   * - ``read_data_o``
     - buffer to ``lny_in``
     - ``stored_t``
     - the picked flit, one cycle after the read
   * - ``pop_i``, ``pop_vc_i``
     - ``lny_in`` to buffer
     - ``logic``, one bit per VC
     - the registered grant and pick. The slot is freed and the entries
       move up at the end of the cycle.
   * - ``held_o``
     - buffer to ``lny_in``
     - count per VC
     - flits held after the pending pop, also the occupancy sent
       upstream
   * - ``filled_o``, ``entry_o``
     - buffer to ``lny_in``
     - flags and ``entry_t`` per VC
     - fill flags and the first three entries (slot, first, last,
       routing fields), before the pending pop
   * - ``open_o``
     - buffer to ``lny_in``
     - one bit per VC
     - the best-effort VC is inside a packet

Configuration
-------------

Every unit with registers has a register-bus port (``reg_req_t`` in,
``reg_rsp_t`` out) and decodes its own block of word addresses (see
``lny_pkg``). A request holds ``valid`` and its fields until the unit
answers with a one-cycle ``ready``, which carries ``rdata`` and
``error``. An unmapped address in a block answers with ``error``.
Units report events for the error log and the counters on a
``log_event_t`` port.
