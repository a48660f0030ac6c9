#!/bin/sh
# Builds and runs the macro mapping check of the RAM wrappers. $1 is the build folder, $2 the
# elaborated design that make synth writes (rams.json), elaborated here when it is not given.
set -e
rams=${2:-$1/rams.json}
mkdir -p "$1"
if [ -z "$2" ]; then
  yosys -q -l "$1"/rams.log -p "read_slang -f rtl/qh_rnic.f --top qh_rnic --keep-hierarchy; \
    hierarchy -top qh_rnic; memory_collect; write_json $rams"
fi
python3 syn/ram_check/shapes.py "$rams" "$1"/ram_check_shapes.svh
verilator --binary -j 2 -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-WIDTHTRUNC -Wno-PROCASSINIT --top ram_check +define+QH_FAKERAM \
  +incdir+"$1" -Mdir "$1" rtl/common/qh_ram_1r1w.sv rtl/common/qh_ram_1r1w_be.sv rtl/common/qh_ram_tiled.sv \
  rtl/common/qh_ram_slice.sv syn/ram_check/*.sv
"$1"/Vram_check | tee "$1"/ram_check.log
grep -q '^PASS' "$1"/ram_check.log
