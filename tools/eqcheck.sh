#!/bin/sh
# ==============================================================================
# eqcheck.sh : netlist against its RTL by the equivalence checker
# ==============================================================================
#
# Usage: eqcheck.sh CONFIG NETLIST STAGES WORK [TOP [NAME=VALUE..]]
# CONFIG is full or reduced, STAGES the folder that synthesis wrote with
# -stages, WORK a folder of its own, which is emptied first, TOP the module
# (hf_top by default), and NAME=VALUE the parameters it was synthesized with.

set -eu

root=$(cd "$(dirname "$0")/.." && pwd -P)
rtl=${HF_RTL_DIR:-$root/rtl}
config=$1
netlist=$2
stages=$3
work=$4
top=${5:-hf_top}
shift $(( $# < 5 ? $# : 5 ))
params=""
for param in "$@"; do
  params="$params -G $param"
done
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
threads=${HF_THREADS:-3}

# The checker refuses links and inputs in its own folder: copy them one below
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

# Slow-corner cells and the macros, as synthesis read them
libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  name=asap7sc7p5t_${group%.gz}
  case $group in
    *.gz) gzip -dc "$lib_dir/asap7sc7p5t_$group" > "$work/in/$name" ;;
    *)    cp "$lib_dir/asap7sc7p5t_$group" "$work/in/$name" ;;
  esac
  libs="$libs in/$name"
done
macro_libs=""
for lib in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
  cp "$lib" "$work/in/"
  macro_libs="$macro_libs in/$(basename "$lib")"
  libs="$libs in/$(basename "$lib")"
done

# Reference from the RTL
defines=""
[ "$config" = reduced ] && defines="-D HF_CFG_REDUCED"
sources=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' -e '/^+/d' "$rtl/hf.f" \
          | sed "s|^|$rtl/|")
cd "$work"
# shellcheck disable=SC2086
gatesyn ref --top "$top" --threads "$threads" $(for l in $macro_libs; do echo --lib "$l"; done) \
  $defines $params -I "$rtl" --findings in/ref.found -o in/ref.v $sources > ref.log 2>&1 || {
  tail -20 ref.log
  echo "FAIL eqcheck: reference not written"
  exit 1
}

# An x of the RTL (a read past the end of an array) lets the netlist take any
# value there, as synthesis may.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' in/ref.found; then
  golden_x=dont_care
fi

lib_list=$(echo $libs | sed -e "s/ /', '/g" -e "s/^/'/" -e "s/\$/'/")
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/st']
report_json: 'eqcheck.json'
log_file: 'eqcheck.log'
budget_wall_s: 3600
threads: $threads
JOB

status=0
eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
tail -5 eqcheck.out
if [ $status -eq 0 ]; then
  echo "PASS eqcheck: $top ($config) netlist equal to its RTL (golden_x $golden_x)"
else
  echo "FAIL eqcheck: exit $status"
fi
exit $status
