Register unit
=============

``cw_reg`` is the APB4 slave of the block. It answers the global registers
itself and passes every other access to the unit that PADDR[23:20] selects,
over that unit's configuration port (*Configuration port* in the architecture
document). It also holds the sticky alarms and drives ``irq``. The register
map is in *Register map* and *Global registers* of the *Clearwater-OLT
interface specification*.

The parameter ``UNITS_PRESENT`` has one bit per unit number. Bit 0 is
ignored because the global registers are always there. The default,
0x00FE, has units 1 to 7. An access to a unit without its bit set answers
PSLVERR, and that unit's ``init_done`` is not waited for.

Access timing
-------------

An APB transfer has its setup phase in one cycle and its access phase from
the next. Call the first access-phase cycle A. The unit samples the transfer
in cycle A and answers as follows.

============================================= ================================
Access                                        PREADY high in
============================================= ================================
Global register, or refused by the register   A + 1
unit (not ready, partial PSTRB, no such unit)
Unit that acknowledges *d* cycles after its   A + 2 + *d* (*d* = 0 to 12)
request rises
Unit that does not acknowledge by *d* = 12    A + 14, with PSLVERR
============================================= ================================

So PREADY is never later than 14 cycles into the access phase. The request to
the unit rises in cycle A + 1, with the address (PADDR[19:2] and two zero
bits), the write flag and the write data held until the acknowledgment. Only
one request is outstanding at a time. On a timeout the request is withdrawn,
CFG_TIMEOUTS counts one, and alarm bit 6 is set.

A unit must not acknowledge after its request has fallen. We ignore an
acknowledgment while no request is pending, but a late one that arrives
during a later request to the same unit would be taken for that request.

Ready and reset
---------------

STATUS.ready is set one cycle after the last present unit raises
``init_done``, and from that cycle every access behaves normally. Before it,
every access except a read of STATUS answers PSLVERR with PRDATA 0, and no
unit sees a request. ``rst_n`` clears every register, drops a pending unit
request and abandons the APB transfer in progress, so the master starts over
after reset.

Verification
------------

The testbench ``tb_reg`` has an APB master class, a
responder model behind each of the eleven configuration ports with random
acknowledgment delays (0 to 12), errors and timeouts, and a register model
that predicts PSLVERR, PRDATA, the PREADY cycle, the control outputs and
``irq`` for each transfer. It covers accesses during initialization, in the
last cycle before ready and in the first cycle of ready, every global
register, an alarm raised in the cycle of its clear, partial strobes, absent
units, every present unit answering after a random delay and once with a
timeout, 300 back-to-back transfers, 800 random transfers (delays drawn
uniformly from 0 to 12, 10% errors, 5% timeouts), and a reset while a unit
request is pending followed by an access in the first cycle of ready. The
bound checker ``cw_reg_checker`` asserts the PREADY bound, one request at a
time, stable requests, no request before ready, zero read data with PSLVERR
and the ``irq`` equation. The same target also compiles the register header
``sw/cw_olt_regs.h`` as C99 with warnings as errors.

``make test-reg`` runs ``tb_reg`` (units 1 to 7 present) from reset with seed
1 and with every register of ``cw_reg`` starting from a random value (seed
2), then ``tb_reg_all`` with units 1 to 11 present.

================================== ========================================
Run                                Result
================================== ========================================
``tb_reg``, seed 1                 20,854 passed, 0 failed
``tb_reg``, random start, seed 2   21,100 passed, 0 failed
``tb_reg_all``, seed 1             23,329 passed, 0 failed
================================== ========================================
