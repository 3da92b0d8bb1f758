Program replay traces
=====================

We check load values against real single-thread programs by replaying their memory operations through the LSU with random delays. The requirements ask for Spike with commit logging as the reference. Spike is not served by the package registries reachable from our build hosts, so QEMU's user-mode emulator (``qemu-riscv64``) stands in for it and runs the same static ELF files.

The programs are in ``dv/tests/cases``. They are built for RV64IMAC and the LP64 ABI without a C library, check their own results, and end with the Linux exit call. The ``iss-traces`` make target runs each one under QEMU with one instruction per translation block and the register state logged before every instruction. ``dv/scripts/iss_trace.py`` decodes every load, store, AMO, LR and SC from the instruction bits, takes the address from the base register before the instruction, the operand of an AMO or SC from rs2 before it and the value from rd after it, and writes ``build/iss/<name>.trace``. The converter fails on a nonzero exit status, a log line it cannot parse, a gap in the program counter sequence and any access that crosses a doubleword. It then replays its own trace on a byte memory and fails if any value read differs. The replay also refuses an SC that succeeds without an LR of its address since the last SC, and an SC that fails while an LR of its line holds, because the LSU keeps one reservation per line and would let that SC succeed.

Trace format
------------

A trace is text with one record per line and fields separated by single spaces. Addresses and values are hexadecimal without a prefix. Every ``M`` record comes before the first operation or call, operations are in program order, and the ``F`` records close the trace.

============================================  ==================================================
Record                                        Meaning
============================================  ==================================================
``M <addr> <value>``                          Initial doubleword at an 8-byte aligned address
``L <pc> <addr> <size> <signed> <value>``     Load of 1, 2, 4 or 8 bytes, value as written to rd
``S <pc> <addr> <size> <data>``               Store, data is the full source register
``A <pc> <addr> <size> <func> <data> <v>``    AMO of 4 or 8 bytes, old value as written to rd
``LR <pc> <addr> <size> <func> <value>``      LR of 4 or 8 bytes, value as written to rd
``SC <pc> <addr> <size> <func> <data> <r>``   SC of 4 or 8 bytes, result 0 (success) or 1
``F <addr> <mask> <value>``                   Final doubleword holding a written byte, for the
                                              bytes set in the 8-bit mask
``C <pc> <target>``                           Call (a jump that links ``ra`` or ``t0``)
``R <pc> <target>``                           Return (a jump through ``ra`` or ``t0`` without link)
============================================  ==================================================

A call or return record is placed between the memory operations that come before and after the jump in program order.

For atomics ``func`` holds the AMO function (funct5, zero for LR and SC) in bits 4:0, rl in bit 5 and aq in bit 6, and ``data`` is the full source register. Word results are sign-extended as in rd.

Initial doublewords are derived from the loads, LRs and AMOs of bytes the program has not yet written. Bytes that are never read are given as zero. A load or AMO into x0 still appears, and its value is taken from the memory rebuilt from the trace because QEMU leaves no record of it. An AMO into x0 whose bytes are not yet known is refused, unless it is a swap. An SC into x0 is refused. The final doublewords come from the same replay. Bytes of a doubleword that neither an ``M`` record nor a write gives are left out of its mask.

The trace contains no timing, no instruction fetches and no register state other than load values and store data. Fences and non-memory instructions other than calls and returns are dropped, and floating-point accesses are rejected.
