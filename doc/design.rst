==========================
Anticosti-ACQ design notes
==========================

1. Engine
=========

One transform engine does all the arithmetic of a search. A job is a stream
of transforms of three kinds: one code transform, the data transforms that
fill the spectrum store, and the correlation transforms that feed detection.
The sequencer issues them back to back, so the transform engine is busy
nearly every cycle, and the cycle budget of a job follows from the pass
schedule of the transform.

The correlation of a block with the code is computed as a forward DFT of the
conjugated product, because ``|IDFT(Y)| = |DFT(Y*)| / N`` and only power is
used. One forward-only datapath therefore serves both directions.

2. Clocks and units
===================

The engine clock ``clk`` runs every unit, both AXI ports and all RAMs. The
front-end clock ``fe_clk`` runs only the sample packer of capture. Samples
cross in one asynchronous FIFO with Gray-coded pointers, and control crosses
in two-flop synchronizers behind ``aq_sync``. Table 1 lists the units.

.. table:: Table 1. Units

   ==================  ===================================================  ===============================================
   Unit                Function                                             RAMs
   ==================  ===================================================  ===============================================
   aq_capture          Sample packing, FIFO, snapshot writer, epochs,       Snapshot, 40,000 x 64, single port
                       residency, pinning
   aq_replica          Carrier NCO lanes for data, code NCO lanes for       Chip buffer, two codes, 1R1W
                       codes, lane prefetch
   aq_transform        Good-Thomas mapping, radix-5 and power-of-two        Working memory, 5 banks of N/5 x 40, 1R1W
                       Winograd passes, block floating point
   aq_spectrum_store   Spectrum slots and code spectrum, shifted read,      Slots, 5 banks of S x 2^ceil(log2(N/5)) x 32,
                       conjugate multiply                                   code, 5 banks of N/5 x 32, single port
   aq_detect           Power, accumulation, peak and second peak, floor,    Accumulators, one per lane, banks of at most
                       ratio test                                           1,024 words per slot, 1R1W
   aq_sequencer        Job loop, slot tags, refills, abort, records         None
   aq_host             Registers, interrupt, AXI4 manager, rings            None
   ==================  ===================================================  ===============================================

Units are connected through SystemVerilog interfaces with modports. The top
level ``aq_top`` has flat ports. Shared pieces are the package ``aq_pkg``,
the RAM wrappers ``aq_ram_sp`` and ``aq_ram_1r1w``, ``aq_sync``,
``aq_fifo``, ``aq_async_fifo`` and the multiplier ``aq_mul``. Every product
of the datapath (transform kernels and twiddles, store conjugate products,
detect power, floor and ratio, replica wipe-off) is an ``aq_mul``, which
spans two register stages from its operand registers to its product
register. A sum of two products is folded into its carry-save tree.

3. Dataflow
===========

Every transform moves through one lane format. A lane beat carries five
complex points at indices n0 + j N/5 for lanes j = 0 to 4, the offset n0 and
a valid bit. Sources present n0 in increasing order and may leave bubbles. The
sink never stalls the transform, so the last pass needs no backpressure.
Table 2 lists the transform kinds.

.. table:: Table 2. Transform kinds

   ===========  =======================================  ==================================  ============
   Kind         First-pass source                        Last-pass sink                      Per job
   ===========  =======================================  ==================================  ============
   Code         Replica code lanes, chips as +1 or -1    Code spectrum                       1
   Data         Replica carrier lanes, wiped-off block   Spectrum slot with exponent, tag    Section 4
   Correlation  Store, conj(X_b[(m + k_c) mod N]) C[m]   Detect, with cell and block flags   42 T
   ===========  =======================================  ==================================  ============

4. Search schedule
==================

Cell c is the bin shift k_c = floor(c / 2) - 10 of the spectrum wiped off at
-250 Hz (even c) or +250 Hz (odd c). Detect holds A accumulators, so cells
are processed in sets of A cells that share one offset. The narrowband build
has three sets of seven per offset, the wideband build 21 sets of one. For
each offset and each cell set, the blocks are taken in groups of S (or S/2
when 2T <= S, so that both offsets stay resident). The data transforms of a
group are issued for blocks whose slot tag misses, then one correlation
transform for each cell of the set and each block of the group. Table 3 gives
the transform counts of a job whose spectra are not stored yet, with
sets = 21/A per offset. The sequencer datasheet gives examples and the effect
of stored spectra.

.. table:: Table 3. Transforms per job

   ==========  ===================================  =======================
   Case        Data transforms                      Correlation transforms
   ==========  ===================================  =======================
   T <= S      2 T                                  42 T
   S < T < 2S  2 (T + (sets - 1) x 2 (T - S))       42 T
   T >= 2S     2 x sets x T                         42 T
   ==========  ===================================  =======================

5. Budgets
==========

Table 4 gives the cycle budget, with at most 40 cycles of drain at each pass
boundary. The measured figures are in the README, with the make target that
measured each.

.. table:: Table 4. Cycle budget

   =========================================  ===========================  =====================
   Quantity                                   Budget                       Target
   =========================================  ===========================  =====================
   Narrowband transform                       5,250 + 5 x 40 = 5,450       6,000
   Wideband transform                         26,000 + 6 x 40 = 26,240     27,500
   Narrowband job, T = 1 (45 transforms)      about 250,000                280,000 per block
   Narrowband job, T = 64                     about 262,000 per block      280,000 per block
   =========================================  ===========================  =====================
