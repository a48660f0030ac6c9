#!/bin/sh
# Builds and runs the macro mapping check of the RAM wrappers; $1 is the build folder
set -e
verilator --binary -j 2 -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-WIDTHTRUNC -Wno-PROCASSINIT --top ram_check +define+QH_FAKERAM \
  -Mdir "$1" rtl/common/qh_ram_1r1w.sv rtl/common/qh_ram_1r1w_be.sv rtl/common/qh_ram_tiled.sv \
  rtl/common/qh_ram_slice.sv syn/ram_check/*.sv
"$1"/Vram_check | tee "$1"/ram_check.log
grep -q '^PASS' "$1"/ram_check.log
