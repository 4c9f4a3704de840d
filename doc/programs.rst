Programs and traces
===================

The testbench replays the memory operations of real RV64 programs. Each
program in ``dv/programs`` is compiled with ``riscv64-unknown-elf-gcc`` and run
in user mode on ``qemu-riscv64``. The script ``scripts/iss_trace.py`` turns the
simulator's log into a trace, one memory operation a line in program order,
with the value that every load returned. The core model issues these
operations out of order to the LSU, and every value that the LSU returns must
match the trace.

The traces in ``dv/tests/cases`` are generated files and are committed with
their generator. CI reads the committed traces and never runs the compiler or
the simulator.

Reference simulator
-------------------

The requirements name Spike with ``--log-commits``. Spike is not served by the
package registries that this project can use, so the nearest served
instruction-set simulator is used instead: ``qemu-riscv64`` from the Debian
package ``qemu-user`` (version 10.0.13 when the committed traces were made).

QEMU can log memory accesses through its TCG plugins (the ``execlog`` plugin),
but the Debian build of ``qemu-riscv64`` has no plugin support. It rejects the
``-plugin`` option as unknown, and the package ships neither plugins nor
``qemu-plugin.h``. A plugin of the project's own could therefore not be loaded
either.

The log that is used instead is QEMU's own CPU state log. With
``-one-insn-per-tb -d cpu,nochain``, QEMU writes the program counter and all 32
integer registers before every instruction. The script reads each instruction
word from the ELF image and decodes the loads, stores, AMOs, LR, SC and fences.
It takes the address from the base register before the instruction, the store
data from the source register before it, and the load, LR and AMO result from
the destination register after it. For a single-hart integer program this
carries the same information as Spike's commit log.

The script checks its own result. It keeps a byte image of memory, built from
the ELF image and every store, SC and AMO in the log, and it stops with an
error when a load, LR or AMO register value differs from that image. It also
fails when the program exits with a status other than 0, when an instruction
reads a byte that is neither in the ELF image nor written before, and on any
compressed, floating-point or unknown memory instruction.

The PyPI emulators named as alternatives (``riscv-emulator`` and ``rvsim``)
were not installed or tried, because the QEMU log met the need.

Programs
--------

Every program is a freestanding C file. The start file ``crt0.S`` sets ``gp``,
points ``sp`` at a 4 KiB stack in ``.bss``, calls ``main`` and exits through
the Linux ``exit`` system call with the value that ``main`` returned. A program
checks its own results and returns 0 only when they are right, so a status
other than 0 fails ``make programs``. The header ``program.h`` has one inline
function per load and store instruction, which you should use wherever the
exact instruction, size and address matter, because the compiler may otherwise
merge, widen or drop accesses.

.. list-table:: Programs (ops counted by ``make programs``)
   :header-rows: 1

   * - program
     - contents
     - ops
   * - ``memcpy_misaligned``
     - copies between buffers at six offset and length pairs, with misaligned
       doubleword loads and aligned stores, some across a 64-byte line
     - 535
   * - ``memset_misaligned``
     - fills with misaligned doubleword stores followed by word, halfword and
       byte stores, and reads back with ``lwu``, ``lh`` and ``lb``
     - 218
   * - ``list_walk``
     - builds a 64-node linked list in shuffled order, walks it, unlinks every
       other node and walks it again
     - 1088
   * - ``sizes_ext``
     - stores of every size, then every load and extension at every aligned
       offset and at misaligned offsets, checked against byte loads
     - 524
   * - ``forward``
     - stores followed at once by loads of the same, contained, wider,
       partially overlapping and adjacent bytes, from one to three stores,
       across 8-byte and 64-byte boundaries
     - 256
   * - ``transpose``
     - 12 x 10 word matrix transposed out of place, 8 x 8 halfword matrix in
       place
     - 720
   * - ``sort``
     - quicksort of 64 signed words
     - 1760
   * - ``fence``
     - stores and loads separated by ``fence w,w``, ``r,r``, ``r,rw``,
       ``rw,rw``, ``iorw,iorw``, ``w,r``, ``rw,w``, ``o,i`` and ``fence.tso``
     - 81
   * - ``atomic_amo``
     - every AMO operation in word and doubleword size with every
       combination of ``aq`` and ``rl``, a word AMO on the upper half of a
       doubleword, loads and stores right after an AMO
     - 46
   * - ``atomic_lrsc``
     - LR/SC retry loops, SC without a reservation and to another line
       (both fail), compare-and-swap that succeeds and one that fails
     - 38

Programs whose name starts with ``atomic_`` use AMO, LR or SC. They are kept
apart so that a replay can skip them while the LSU does not build atomics. The
reader also counts atomic records, so a replay can check this.

Every address that a program touches lies in its ELF image, that is the text
at ``0x10000`` and the data and ``.bss`` after it. No address reaches bit 32,
so the testbench can run the traces untranslated (Bare mode, physical address
equal to virtual address).

Trace format
------------

A trace is a text file. Lines that start with ``#`` and blank lines are
comments. The first line names the program and the command that made the
trace, and the next lines give the simulator and compiler versions and the
counts. Then follow the ``init`` lines, the operation lines and one ``end``
line, which nothing but comments may follow.

An ``init`` line gives the initial contents of one naturally aligned
doubleword that the program reads before it writes all of it:

.. code-block:: text

   init 0000000000012290 0000000000000000

Both fields are 16 hexadecimal digits. The value is little-endian, so its low
byte is at the address. Bytes that no ``init`` line covers and that no older
store wrote are never read.

An operation line has ten fields separated by single spaces:

.. code-block:: text

   27 0000000000010168 lr 4 s 0000000000012288 ffffffff80000000 0000000000000000 - aq

.. list-table:: Operation fields
   :header-rows: 1

   * - field
     - format
     - meaning
   * - ``seq``
     - decimal
     - position in program order, starting at 0 with no gap
   * - ``pc``
     - 16 hex digits
     - address of the instruction
   * - ``kind``
     - word
     - ``load``, ``store``, ``amo``, ``lr``, ``sc`` or ``fence``
   * - ``size``
     - decimal
     - access size in bytes (1, 2, 4 or 8), 0 for a fence
   * - ``ext``
     - ``s``, ``u`` or ``-``
     - extension of the returned value: ``u`` for ``lbu``, ``lhu`` and
       ``lwu``, ``s`` for other loads (``ld`` included), LR and AMO, ``-`` for
       stores, SC and fences
   * - ``address``
     - 16 hex digits
     - virtual address of the first byte, 0 for a fence
   * - ``value``
     - 16 hex digits
     - load, LR and AMO: the 64-bit value written to the destination
       register, extended as ``ext`` says (the old memory value for an AMO).
       SC: 0 on success, 1 on failure. Store: the stored bytes, zero-extended.
       Fence: 0
   * - ``data``
     - 16 hex digits
     - store, AMO and SC: the whole 64-bit source register, as it goes on the
       store-data port. Otherwise 0
   * - ``op``
     - word
     - AMO: ``swap``, ``add``, ``xor``, ``and``, ``or``, ``min``, ``max``,
       ``minu`` or ``maxu``. Fence: the predecessor and successor sets joined
       by a dot (``rw.w``, ``iorw.iorw``), or ``tso`` for ``fence.tso``.
       Otherwise ``-``
   * - ``order``
     - word
     - ``aq``, ``rl``, ``aqrl`` or ``-``, set only for AMO, LR and SC

AMO, LR and SC are naturally aligned words or doublewords. Loads and stores
may be misaligned and may cross an 8-byte or 64-byte boundary. A failed SC
writes nothing. The ``end`` line gives the number of operation lines:

.. code-block:: text

   end 38

The script refuses a program with more than 5,000 operations (option
``--max-ops``), to keep the replay short.

Trace reader
------------

The class ``sfl_tb_trace`` in ``dv/tb/sfl_tb_trace.svh`` reads a trace into a
queue of records. It is plain SystemVerilog for Verilator and needs the types
of ``sfl_pkg`` in scope. Call ``load(path)``. It returns 1 when the whole file
was read, and otherwise 0 with the file, line and reason in ``error``. A
missing file, a malformed line, a sequence gap, an unknown kind, size,
extension, operation or ordering, a misaligned atomic, or a missing or wrong
``end`` line is an error.

.. list-table:: Members of ``sfl_tb_trace``
   :header-rows: 1

   * - member
     - meaning
   * - ``records``
     - queue of ``sfl_tb_trace_rec_t``, in program order
   * - ``init_mem``
     - initial doublewords, indexed by their aligned address
   * - ``atomic_count``, ``has_atomics()``
     - number of AMO, LR and SC records
   * - ``name``, ``path``
     - trace name (file name without extension) and path
   * - ``error``
     - reason of the last failed ``load``
   * - ``describe(rec)``
     - one record as text for messages

.. list-table:: Fields of ``sfl_tb_trace_rec_t``
   :header-rows: 1

   * - field
     - meaning
   * - ``seq``, ``pc``, ``va``, ``value``, ``data``
     - as in the trace
   * - ``mtype``
     - ``MOP_LOAD``, ``MOP_STORE``, ``MOP_AMO``, ``MOP_LR``, ``MOP_SC``,
       ``MOP_FENCE`` or ``MOP_FENCE_TSO``
   * - ``bytes``, ``size``
     - size in bytes and as ``mem_size_e`` (``SIZE_B`` for a fence)
   * - ``is_unsigned``
     - set for ``lbu``, ``lhu`` and ``lwu``
   * - ``amo_op``
     - AMO operation (``AMO_SWAP`` for other kinds)
   * - ``aq``, ``rl``
     - ordering bits
   * - ``fence_pred``, ``fence_succ``
     - fence sets (``rw`` for both in ``fence.tso``)

The file ``dv/tests/cases/programs.list`` names every program trace, one a
line. The test ``trace`` (``make test ONLY=trace``) reads the hand-written
trace ``dv/tests/cases/trace_reader/good.trace`` and checks its decoded
fields, checks that the seven malformed inputs in the same folder and a
missing file are refused, and then reads every listed program trace and replays it in program order over
its ``init`` lines, checking every load, LR and AMO value and every SC result.
This in-order replay checks the traces and the reader, not the LSU.

Replay on the LSU
-----------------

``make test`` runs one test per listed trace, ``replay_<program>``, on the
one-LSU bench. The core model issues the operations out of order with random
delays, mispredictions and snoops, and every load value, AMO old value, LR
value and SC result must equal the trace (Verification, "Program replay").
An empty or missing ``programs.list`` leaves the test
``replay_list_missing``, which fails. The traces of the ``atomic_`` programs
need AMO, LR and SC in the LSU.

Rebuilding the traces
---------------------

Run ``make programs`` to compile every program into ``build/programs`` and
rewrite its trace and ``programs.list``. You need the Debian packages
``gcc-riscv64-unknown-elf`` and ``qemu-user`` and Python 3. The target
installs nothing, and it fails with a message that names the missing tool.
Addresses and PCs change with the compiler version, so commit every trace
together with the program change that produced it. Each trace records the
compiler and simulator versions that made it.

To add a program, put ``<name>.c`` (or ``<name>.S``) in ``dv/programs`` and run
``make programs``. The compiler options are ``-O2 -march=rv64ima -mabi=lp64
-static -nostdlib -ffreestanding`` with warnings as errors. A program must not
use compressed or floating-point instructions, must not write an SC result to
``x0``, and must not read memory that it has not written outside its
initialized data. A load to ``x0`` is allowed, and its value is then taken
from the memory image.
