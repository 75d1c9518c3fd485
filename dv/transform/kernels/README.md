# Transform kernel testbench

## 1 Running

The testbench is built and run from the repository root with one command:

    make -C dv/transform/kernels test

It lints each kernel alone with Verilator `-Wall`, builds the testbench with `--assert -Wall`, writes fixed-seed stimuli, runs the simulation and checks every result against numpy float64. Build products and stimulus files go to `build/xf_kernels/`. The command prints one line per kernel with its worst error in LSB and exits non-zero on any failure.

## 2 Instances

The testbench drives the following instances, each from its own stimulus file.

| Instance | Module | Parameters | Latency (cycles) |
|---|---|---|---|
| r5_25 | aq_xf_r5 | N2 = 25 | 11 |
| r5_125 | aq_xf_r5 | N2 = 125 | 11 |
| r5_625 | aq_xf_r5 | N2 = 625 | 11 |
| p8 | aq_xf_p8 | | 9 |
| p16 | aq_xf_p16 | | 11 |
| p2 | aq_xf_p2 | | 7 |
| units | aq_xf_round | two rounder sizes | 2 |

The kernels carry a 16-bit tag, set to the beat number. The bound checker `aq_xf_kernel_chk` is compiled in, so its assertions run as well.

## 3 Stimuli

Every kernel receives 11,224 beats in the classes below, where g is the shift that keeps full-scale input inside 20 bits (3 for r5, 4 for p8, 5 for p16 and 2 for p2).

| Class | Beats | Input | Shift |
|---|---|---|---|
| full_scale | 3,000 | uniform over the 20-bit range | g |
| gaussian | 1,000 | normal with sigma 2^19 / 5, clipped to 20 bits | g |
| shift0 | 2,000 | uniform within 2^(19-g) | 0 |
| shift_sweep | 3,000 | uniform, scaled down for shifts below g | -32 to 31 |
| clip | 1,000 | full scale | g-4 to g-1, -3 to 0 |
| corner | 24 | all inputs at one extreme code, or alternating extremes | 0, g-1, g |
| tie | 1,000 | impulse at x0, an odd multiple of 2^(s-1) | 1 to 7 |
| impulse_left | 200 | impulse at x0 | -4 to 0 |

The radix-5 twiddle exponents are 0 in one case of five, one of 1, (N2-1)/2, (N2+1)/2, N2-1 or an exponent whose component rounds to magnitude 1.0 in one case of ten, and uniform otherwise. The radix-2 exponents favour 0 and 8 in the same way. The first 2,000 beats form one burst without gaps, and later beats are separated by random gaps of 1 to 3 idle cycles that carry random data. A reset of three cycles is applied in the middle of the stream, with beats in flight and in_valid high.

## 4 Checks

Every output component is compared with three float64 references. An output that the kernel computes without a constant multiply (the DC term of r5, the even outputs of p8, every fourth output of p16, a p2 butterfly with exponent 0 or 8 or a zero lower input, and any impulse at x0 with unit twiddles) must equal the exact DFT divided by 2^s, rounded half to even and clipped, bit for bit. Every output must lie within 0.5 + E / 2^s LSB of the same algorithm evaluated with the kernel's 18-bit constants and twiddles, and within 0.5 + (E + |dM| |x|) / 2^s LSB of the exact DFT with exact twiddles. Here s is the shift, dM is the difference between the DFT matrix and the matrix that the 18-bit constants realise, and E is the intermediate rounding bound below.

| Kernel | E (LSB of the unshifted result) | Rounded products per output component |
|---|---|---|
| r5 | 3 x 2^-6 x sqrt(2) + 2^-8 = 0.070 | 3 at 5 fraction bits, scaled by the twiddle, then the twiddle sum once at 7 fraction bits |
| p8 | 2 x 2^-6 = 0.031 | 2 at 5 fraction bits |
| p16 | 5 x 2^-6 = 0.078 | 5 at 5 fraction bits |
| p2 | 2^-8 = 0.004 | the twiddle sum once at 7 fraction bits |

The twiddle multiply forms each component as the sum of its two products and rounds that sum once, so a twiddle adds one rounding of 2^-8 to the bound. The constant multiplies round each product on its own.

out_sat must be high when the constant model puts a component beyond the clip boundary by more than E / 2^s, and low when every component lies inside it by more than E / 2^s. The few beats in between are counted as undecided. Each kernel must produce its outputs in input order at one fixed latency, drop exactly the beats that were in flight at the reset, and keep a back-to-back run of at least 1,000 beats. Every kernel must also reach at least one exact rounding tie and one clip.

The unit harness compares aq_xf_round, bit for bit, with a 64-bit integer reference for 200,000 random inputs, one in eight of them an extreme code, and with every shift code. One input in four is placed on an exact tie. The shared multiplier aq_mul, which every kernel multiply uses, has a unit test of its own outside this testbench.

## 5 Results

The figures below were measured by `make -C dv/transform/kernels test`. The worst error is taken over beats that do not clip, against the exact DFT, for shifts of 0 and above.

| Instance | Worst error (LSB) | At shift 0 | Full scale at shift g | Against the 18-bit-constant model |
|---|---|---|---|---|
| r5_25 | 3.025 | 1.556 | 1.595 | 0.543 |
| r5_125 | 2.102 | 1.484 | 1.546 | 0.533 |
| r5_625 | 2.607 | 1.705 | 1.756 | 0.537 |
| p8 | 0.873 | 0.631 | 0.603 | 0.528 |
| p16 | 1.235 | 0.695 | 0.710 | 0.555 |
| p2 | 1.626 | 1.329 | 1.128 | 0.504 |

The errors above 1 LSB against the exact DFT come from the 18-bit twiddles, whose components carry up to 2^-18 of error, so a result whose magnitude approaches the output range can be off by a few LSB for this reason alone. Against the model with the same constants every kernel stays within 0.56 LSB, which is the final rounding plus less than 0.06 LSB of intermediate rounding. A negative shift multiplies the intermediate rounding error by 2^-s, so left-shifted results are compared in LSB of the unshifted result, where the worst error measured is 0.633 LSB (r5_125).
