# Jarosite-VENC

Jarosite-VENC is an HEVC Main and Main 10 all-intra encoder IP in SystemVerilog. It reads 4:2:0 frames (NV12 or P010) of up to 3840x2160 from memory and writes a conforming Annex B byte stream into a ring in memory, with the reconstruction written back beside it. It is built for ASAP7 at 400 MHz with one clock for the core, AXI4 and APB4, aiming at 30 frames per second at 3840x2160.

```
              APB4                                              AXI4 master (128 bit)
               |                                                 reads ^       ^ writes
            jr_regs  job queue, shadow set, interrupts, unit clocks      |       |
               |                                                         |       |
jr_fetch ------+--- source store, 4 CTU slots ---------------------------+       |
   |                 |                 |                 |                       |
stage 1           stage 2            stage 3             |                       |
jr_rmd  -------> jr_rdo  ----------> jr_lf (deblocking, SAO) --> recon writes ---+
jr_rc            jr_pred             |  SAO parameters                           |
(CTU n+1)        jr_xfm              v                                           |
                 jr_recon   coefficient ring --> jr_cabac --> jr_nal --> stream -+
                 (CTU n)           (CTU n-1)
```

## Features

- 64x64 CTUs, CUs from 64x64 to 8x8 with the 4x4 NxN partition, TBs from 32x32 to 4x4.
- Rough mode decision on source samples in a nine-lane engine, and a fine rate-distortion decision in stage 2.
- CABAC coding of every CTU syntax element, deblocking, SAO syntax, fixed-QP operation with quantization groups.
- APB4 registers with a four-deep job queue, a result FIFO, level interrupts and abort.
- Build parameters BIT_DEPTH (8, 10), MAX_PIC_WIDTH (1920, 4096) and RDO_CAND (2 to 4). The default build is 10, 4096 and 3.

What is built, what is measured and what is still missing is listed in [doc/known_issues.rst](doc/known_issues.rst). The documents start at [doc/index.rst](doc/index.rst): the design, the ports and registers, the exact encoding algorithm, the review table and the test plan.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL, with `rtl/jr_venc.f` listing the whole design and `rtl/pkg/` the shared packages |
| dv/ | Unit testbenches (`dv/unit/`), the reference model (`dv/model/`), test inputs (`dv/tests/`) |
| doc/ | Specification in reStructuredText |
| sw/include/ | Register header `jr_venc_regs.h` |
| syn/ | Constraints and layout settings |
| scripts/ | Generators of the constant tables |
| tools/ | Everything specific to the synthesis, layout and simulation tools, with their versions |

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator and slang on every shipped build), `make elab` (synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets) and `make test` (every unit and top-level test, in parallel, ending with a `N passed, M failed` line). ffmpeg comes from Debian's package and `.ci/run` installs it. The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

No figure has been measured on the integrated design yet. Each figure, once measured, is listed here with the make target that measured it.
