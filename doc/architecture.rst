Architecture
============

The core has eleven units on one clock. Units that work at the sample rate
are time-multiplexed over the 7-cycle sample slot, and units that work at the
carrier rate share one engine per job. Memories are single-port macros behind
``dln_ram_sp``. The plan of units, memories and budgets follows the
prototype description ("DVB-T2 Receiver Prototype: Physical Layer").

.. code-block:: text

   in -> fe -+-> pre --(capture banks)--> fft (preamble) --> sig
             +-> gi  <--(symbol buffers as delay line, acquisition)
             +-> sync --fill--> fft (symbol) --readout--> pmap --> chest --> fdi --> AXI4-Stream
                                            trk <-- pilot taps
      trk --> fe (frequency, phase and rate words)     csr <--> every unit

Signals between units
---------------------

Every name below is a wire in ``rtl/dln_top.v``. A pulse is high for one
cycle. Sample indices are those of ``fe_index``.

Sample stream
~~~~~~~~~~~~~

``fe_valid`` pulses with ``fe_i``, ``fe_q`` and ``fe_index``. Pulses are at
least 6 cycles apart. ``fe_index`` increments by one per pulse and wraps at
2^32. ``fe_ovf`` pulses once per dropped input sample, 9 cycles after the
cycle in which ``in_valid`` took that sample.

``fe_i`` and ``fe_q`` keep the 12-bit format after the fixed gain of the
specification (Offsets and the words sent to the front end), which leaves room
for every rotation of every input, so no sample is clipped. fe applies
``trk_freq_word``, ``trk_phase_word`` and ``trk_rate_word`` at once while
``sync_tracking`` is low. While it is high, a ``sync_fe_update`` pulse names
the gap after the current window, 64 samples before the window ends, with
the update sample in ``sync_fe_sample``; fe takes the words at the pulse and
applies the rate word from that output sample and the frequency and phase
words from the first input sample after its instant.

Preamble and capture banks
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pre_peak`` pulses at each detected preamble with ``pre_peak_index``, the
index of the first sample of part C. A preamble that finds the banks busy
gives ``pre_busy_miss`` instead of a capture.

pre owns the four capture banks (256 x 24 each). After a peak it writes part
A, derotated by its coarse fractional estimate, in the layout of the
specification (Internal formats), and raises ``pre_cap_ready`` with
``pre_cap_index`` (the preamble's ``pre_peak_index``) and ``pre_cap_frac``
(the estimate, frequency-word units). ``pre_cap_ready`` stays high until
``sig_cap_release``. While ``pre_cap_ready`` is high the bank ports are driven
by fft when ``fft_pre_active`` is high and by sig otherwise. Both request
groups carry one enable per bank and the 8-bit bank address at
``addr[8*b +: 8]``; fft also writes ``fft_cap_wdata[24*b +: 24]``. ``cap_rdata``
returns each bank's word ``DLN_CAP_LAT`` cycle after its enable.

sig raises ``sig_fft_req`` when ``pre_cap_ready`` rises and holds it until
``fft_pre_done``. fft runs the 1K preamble transform in place on the banks
when its engine is idle, holds ``fft_pre_active`` high for the whole
transform, and pulses ``fft_pre_done`` with ``fft_pre_exp``. sig then reads
the bins, decodes, pulses ``sig_done`` with the result, and pulses
``sig_cap_release``. ``sig_done`` meets the decode bound per size of the
specification (Decode time), counted from the later of ``pre_cap_ready`` and
the end of the symbol transform that is running at the capture, since the
preamble transform waits for an idle engine. ``sig_index`` is
``pre_cap_index`` and ``sig_frac_word``
is ``pre_cap_frac`` of the decoded preamble. ``sig_int_offset`` is the
integer offset in preamble carriers, positive when the spectrum sits above
its nominal place.

Guard interval and frame parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gi holds the frame-parameter controller. ``gi_fft_log2``, ``gi_guard_entry``,
``gi_guard_len`` and ``gi_nsym`` are the adopted parameters, ``gi_known`` has
one bit each for size (0), guard (1) and count (2), and ``gi_param_change``
pulses when any of them changes. ``gi_peak`` pulses with ``gi_peak_index``,
the index of the first useful sample of the symbol that the correlator found.
``gi_frac_valid`` pulses with ``gi_frac_word``, the residual fractional
offset from the correlator phase, once per adopted guard, and with
``gi_centroid``, the spectrum's mean frequency (turns per sample x 2^16).
trk multiplies the centroid by the clock estimate to take the clock offset's
share out of the fraction.

While ``sync_tracking`` is low, gi uses both symbol buffers as one delay line
of 2 x ``N_max`` samples through ``gi_dl_*``: at most four accesses per
sample slot, one per cycle, ``fft_dl_rdata`` valid ``DLN_DL_LAT`` cycles after
a read enable. ``sync_stop`` pulses when tracking ends. gi then restarts at
the controller's reset rules.

Symbol timing and fill
~~~~~~~~~~~~~~~~~~~~~~

sync places every FFT window and fills it through ``sync_fill_valid``,
``sync_fill_addr`` (0 to N-1, time order) and ``sync_fill_data``. After the
last sample it pulses ``sync_fill_done`` with ``sync_fill_desc``. The
descriptor fields are in ``dln_defs.vh`` (DLN_DESC_*). ``sync_tracking`` rises
when the buffers leave gi, at lock, and falls when tracking ends.
``sync_adopt`` pulses with ``sync_adopt_bank`` at every strong, mapped decode
that the controller accepts in acquisition and at every frame start it
confirms in tracking. csr then copies the live symbol registers into that
bank. sync asks for an adoption only into a bank whose ``csr_bank_busy`` bit is
low. csr counts per bank the symbols tagged and not yet ended, warm symbols
included. ``sync_tag`` tags a fill that will be read (neither held nor
discarded, or warm), and ``fft_tag`` a held symbol that its verdict releases.
A symbol ends on every path out:

- ``fdi_end`` with ``fdi_end_bank`` when fdi has written it whole, dropped it
  for its cell count, refused its settings or abandoned it, or has taken the
  last carrier of a warm symbol;
- ``pmap_drop_end`` with ``pmap_drop_bank`` when the next fill or a take-back
  removes it before its last carrier reached fdi, unless ``pmap_drop_held``
  shows it was never released;
- ``fft_untag`` when a tagged symbol is taken back before its readout;
- ``pmap_cfg_err`` for the symbol in the work buffer.

A window that will never be read is not tagged, so it ends nowhere.

In tracking sync keeps one record per bank for the frame that uses it: the
expected preamble start, whether the start is confirmed, whether the verdict
is known and whether the adoption is done. ``sync_open`` has one bit per bank
that is high while that frame's symbols must be held, and ``sync_discard``
one bit per bank whose frame ended tracking. A descriptor filled while its
bank's bit of ``sync_open`` is high, or while ``sync_miss_hold`` is high, has
DLN_DESC_HOLD set. A warm window
(Symbols before the output in the specification) has both DLN_DESC_DISCARD
and DLN_DESC_WARM set, and no hold. A warm window done while its frame's
bit of ``sync_open`` or ``sync_miss_hold`` is high is not marked warm, and is
discarded unread. sync counts the frame
starts before the output in a 4-bit count that clears with tracking, and the
output starts at the first frame start that finds the count at or above
TRACK[23:20], so the windows of the whole warm frames before it are marked
like the rest. ``sync_rate_valid`` pulses
with ``sync_rate_est``, the residual rate to add to the rate word, before the
first fill.

A preamble off its expected start (Preambles off the expected start in the
specification) raises ``sync_miss_hold`` from its report until its decode or
its deadline, and ``sync_miss_discard`` stays high when tracking ends during
that hold, until tracking starts again. The windows behind it that completed
before the report are taken back: sync sets the cancel bits of their slots
in ``sync_slot_cancel``.

Every window takes a slot of sync's table of symbols in flight when its fill
completes, and the slot travels in the descriptor (``DLN_DESC_SLOT_LSB``).
fft, pmap, chest and fdi each return a slot on ``*_slot_free`` when the
symbol leaves the path at that unit (fdi when it starts the pass that
outputs the symbol's first cell), and the software reset frees them all. A
cancel bit stays set until its slot is freed.

Work buffer
~~~~~~~~~~~

At ``sync_fill_done`` fft swaps the buffers and transforms the new work
buffer. ``fft_work_valid`` rises when it is transformed and stays high until
``work_done`` pulses; ``fft_work_desc`` is the descriptor with the exponent
set. The readout port takes ``fft_rd_en`` with ``fft_rd_addr``, the shifted
bin (0 is the lowest frequency), in any cycle while ``fft_work_valid`` is high,
and returns ``fft_rd_data`` ``DLN_RD_LAT`` cycles later. If a fill completes
while the work buffer is still valid, fft pulses ``fft_work_abort``, drops
``fft_work_valid``, and pulses ``fft_drop``.

A descriptor with DLN_DESC_HOLD set keeps ``fft_work_valid`` low after the
transform. When its bank's bit of ``sync_open`` is low and ``sync_miss_hold``
is low, fft clears the bit and pulses ``fft_tag``, or, when the bank's
``sync_discard`` bit or ``sync_miss_discard`` is high, sets DLN_DESC_DISCARD
instead, so pmap releases the buffer without a cell. A held symbol met by the
next swap is dropped like any other, without ``fft_work_abort``.

A symbol in the work buffer whose slot's cancel bit is set is taken back. While
it is transformed or held, fft sets DLN_DESC_DISCARD, clears DLN_DESC_WARM,
and pulses ``fft_untag`` if the symbol was tagged. Once it is offered for
readout, fft aborts it with ``fft_work_abort`` and ``fft_take``, and pmap ends
its count with ``pmap_drop_end`` unless its last carrier is already on the
stream. fdi drops a cancelled symbol that is stored whole in its cell buffer
before its read pass or exchange, and one on its input when its write ends.

When ``trk_search_active`` is high, pmap reads nothing and passes
``trk_rd_en`` and ``trk_rd_addr`` to the readout port, and ``trk_cp_en`` with
``trk_cp_addr`` to its CP list (``pmap_cp_data`` after ``DLN_TBL_LAT``
cycles). trk then releases the buffer with ``trk_work_done``. The search
reads the cells as the transform left them and turns them itself, by the
window offset ``A + B`` in the searched symbol's descriptor
(DLN_DESC_SHIFT, samples, at most the guard). sync sets that field from the
offset that placed the window, so a SYNC.BACKOFF write reaches the search with
the first window placed after it.

Carrier stream
~~~~~~~~~~~~~~

``pm_valid`` and ``pm_ready`` hand over one active carrier per beat, from
``k = 0`` to ``C-1``: ``pm_cell`` (FFT word turned back by the window offset,
below), ``pm_type`` (DLN_CT_*),
``pm_ref`` (the reference bit ``w_k ^ pn_l``), ``pm_boost`` (DLN_BOOST_*),
``pm_carrier`` (``k``), ``pm_first``, ``pm_last`` and ``pm_desc``, constant over
the symbol. A symbol taken back by ``fft_work_abort``, whether or not its
readout had started, ends with one beat that has ``pm_abort`` and ``pm_last``
high and no carrier. A symbol marked DISCARD gives no beat at all, unless it
is also marked WARM, and then it streams like any other. ``pmap_count_err``
pulses when a symbol's data-cell count differs from its programmed count,
except for a warm symbol.

pmap turns every cell it reads by ``+2 pi (K0 + k - N/2) W / N``, with ``W``
the window offset in the symbol's descriptor. It forms the first carrier's
phase in 16-bit turns with a serial shift-add product over the 15 bits of
``W`` (15 cycles after the symbol is loaded, before its first read), steps
it by ``W * 2^16 / N`` per carrier, and rotates each cell in a pipelined
CORDIC (12 iterations, two per stage, 8 cycles). The phase is exact at every
size, the rotated cell is rounded and saturated to 12 bits, and the readout
keeps one carrier per cycle through a 16-entry output FIFO. The product is
``dln_serial_product``, which trk also uses for the clock term of the guard
fraction. ``pm_desc``
carries the descriptor's low 32 bits (DLN_DESC_STREAM_W), which is all that
chest, fdi and trk's loops use.

The abort beat only ends the stream, and the drop is counted apart from it,
because a stalled stream can hold one abort beat back while later buffers are
taken back before pmap reaches them. At every ``fft_drop`` pmap pulses
``pmap_drop_sym`` with ``pmap_drop_cells``, the programmed cell count of the
symbol taken back, whether or not its readout had started or its transform had
ended. It takes the descriptor from its own symbol or, for a buffer it never
read, from ``fft_work_desc`` of the cycle before the pulse. It counts no
DISCARD symbol, no symbol whose carriers were all on the stream, and no symbol
whose extra data cell is already on the stream, which fdi counts as a
mismatch.

pmap also watches ``sync_fill_valid`` and ``sync_fill_addr`` while it reads a
symbol for the stream, and pulses ``pmap_late`` with ``pmap_late_sym``, the
symbol's index, once the rest of the readout can no longer end before the
fill does (Readout through a stall in the specification).

Cell stream and taps
~~~~~~~~~~~~~~~~~~~~

chest passes only data cells: ``ch_valid`` and ``ch_ready`` with ``ch_i``,
``ch_q``, ``ch_csi``, ``ch_first``, ``ch_last``, ``ch_abort`` and ``ch_desc``,
with the same abort rule. Every pilot's least-squares estimate goes to trk on
``ch_tap_valid`` with ``ch_tap_carrier``, ``ch_tap_est``, ``ch_tap_first``,
``ch_tap_last`` and ``ch_tap_desc``. ``ch_tap_loop`` marks the taps of
loop pilots (Tracking loops in the specification).

trk keeps the loop-pilot taps of the last symbol in its store, one entry per
loop pilot in carrier order, and each new loop pilot reads its predecessor
and writes itself in the next cycle; taps come at most every other cycle.
After each pair it updates the words and passes the pilot-based MER to csr on
``trk_mer`` and ``trk_mer_valid``. ``trk_mer_loss`` pulses when the MER count
reaches MER_CTRL.LOSS_COUNT; sync then ends tracking at the next guard
interval. ``sync_lock_cause`` holds the cause of the last end for
LOCK_CAUSE.

Output events
~~~~~~~~~~~~~

fdi pulses ``fdi_drop_sym`` with ``fdi_drop_cells`` per dropped symbol and
``fdi_count_err`` per count mismatch. The dropped symbols are the ones that
pmap reports, the count mismatches that fdi finds and the symbols that fdi
abandons after ``pmap_late``. From that pulse to the last beat of the symbol
it names, fdi takes every beat in the cycle it is offered and writes none.
A symbol it had not finished writing is counted at its last beat. Between
symbols fdi takes the beats of a warm symbol in the cycle they are offered,
writes none and counts nothing. At its last carrier fdi pulses ``fdi_end``
with the symbol's bank, which ends the warm symbol's use of that bank. An
abandon that meets a warm symbol does not count it either. A report from pmap in
the cycle of a mismatch drop is passed on one cycle later. Each ``*_cfg_err`` pulses when a unit
refuses a configuration.
