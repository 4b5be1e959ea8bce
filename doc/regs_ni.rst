Network interface registers
---------------------------

The network interface decodes word addresses 0x0300 to 0x03FF. Every
register is 32 bits wide. Bits not listed read as zero and ignore
writes. A write to a read-only register, and any access to an address
in the block that is not listed, ends with an error and has no effect.
The NI samples ``valid`` on a clock edge and raises ``ready`` for one
cycle after it, so a requester that drives ``valid`` after one edge
sees ``ready`` on the second edge after that. The counters TIMEOUTS,
ERRORS_IN, ERRORS_OUT, STALE_REQUESTS and STALE_RESPONSES register their
events first and advance two cycles after the event.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x0300
     - TIMEOUT
     - 23:0
     - read-write
     - 0x010000
     - end-to-end timeout in cycles, counted from a request's AR or AW
       handshake. 0 disables timeouts. Must not exceed the time unit's
       drain interval.
   * - 0x0301
     - SETTLE
     - 15:0
     - read-write
     - 0x0100
     - cycles that ``old_bank_released_i`` must stay high before a
       stale epoch stops holding ordered requests
   * - 0x0302
     - INJECT_SHARED
     - 6:0
     - read-write
     - 50 (small build 22)
     - shared flits of the router's local input buffer that the NI may
       use beyond each VC's reservation (RESERVE, see
       :doc:`regs_router`). Must equal the buffer size minus the sum of
       RESERVE, and may only be changed while the NI has no flit in that
       buffer.
   * - 0x0303
     - TAGS
     - 6:0
     - read-only
     - 0
     - read tags given out. A request waiting in the AR or AW register
       is not counted.
   * -
     -
     - 22:16
     - read-only
     - 0
     - write tags given out
   * - 0x0304
     - HOLD
     - 0
     - read-only
     - 0
     - ordered requests of epoch ``!epoch_i`` are outstanding
   * -
     -
     - 1
     - read-only
     - 0
     - epoch ``!epoch_i`` is stale (a timed-out ordered request)
   * -
     -
     - 2
     - read-only
     - 0
     - epoch ``epoch_i`` is stale
   * -
     -
     - 3
     - read-only
     - 0
     - an ordered request head is ready and held by the epoch hold
   * -
     -
     - 4
     - read-only
     - 0
     - quiet hold: CONTROL.quiet is set and the old bank has not been
       released since the last epoch change, so AR and AW are not taken
   * -
     -
     - 5
     - read-only
     - 0
     - start wait: TIMEOUT cycles have not yet passed since the time
       became valid after reset, so AR and AW are not taken
   * -
     -
     - 6
     - read-only
     - 0
     - a write waits in the park buffer
   * -
     -
     - 14:8
     - read-only
     - 0
     - ordered requests of epoch 0 injected and not yet completed
   * -
     -
     - 22:16
     - read-only
     - 0
     - ordered requests of epoch 1 injected and not yet completed
   * - 0x0305
     - TIMEOUTS
     - 31:0
     - read-only
     - 0
     - requests that timed out, wrapping
   * - 0x0306
     - ERRORS_IN
     - 31:0
     - read-only
     - 0
     - transactions completed by an error response, a response with
       SLVERR, or a poisoned response, wrapping
   * - 0x0307
     - ERRORS_OUT
     - 31:0
     - read-only
     - 0
     - error response packets sent, for guard drops and poisoned
       requests, wrapping
   * - 0x0308
     - CONTROL
     - 0
     - read-write
     - 0
     - quiet: from an epoch change until ``old_bank_released_i`` rises,
       take no AR or AW and let responses keep their request's epoch
       (see :doc:`ni`, Quiet commit)
   * - 0x0309
     - STALE_REQUESTS
     - 31:0
     - read-only
     - 0
     - requests from the network discarded unexecuted because their age
       reached TIMEOUT - 64, wrapping
   * - 0x030A
     - STALE_RESPONSES
     - 31:0
     - read-only
     - 0
     - responses dropped because their stamp differs from their tag's or
       their age reached TIMEOUT, wrapping
