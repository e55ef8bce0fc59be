#!/usr/bin/env bash
# The RAM macros stay black boxes on both sides, so they are compared at their pins.
# Both designs start from reset, since synthesis may re-encode a state machine.
set -u -o pipefail

# Module, layout folder, work folder
top=$1
layout=$(realpath "$2")
work=$3
root=$(pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros="fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39"

libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
for macro in $macros; do
  libs="$libs
$lib_dir/$macro.lib"
done

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
netlist=$layout/results/asap7/$top/base/6_final.v
if [ ! -f "$netlist" ]; then
  echo "no routed netlist: $netlist" | tee "$work/result.txt"
  exit 1
fi
cp "$netlist" "$work/in/net.v"

# REFERENCE
# The binner's and the texture unit's units come from their own file lists
file_list=car.f
case $top in
  car_bin_*) file_list=car_bin.f ;;
  car_tex_*) file_list=car_tex.f ;;
esac
lib_args=$(for lib in $libs; do printf -- '--lib %s ' "$lib"; done)
box_args=$(for macro in $macros; do printf -- '--blackbox %s ' "$macro"; done)
if ! (cd "$root/rtl" && gatesyn ref --top "$top" -D CAR_RAM_MACROS $lib_args $box_args --findings "$work/in/ref.found" \
      -o "$work/in/ref.v" -f $file_list) > "$work/ref.log" 2>&1; then
  echo "no reference (see ref.log)" > "$work/result.txt"
  exit 1
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(for lib in $libs; do printf "'%s', " "$lib"; done | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "reset: {rst_ni: 0}"
  echo "reset_cycles: 1"
  echo "hints: ['$layout/stages']"
  echo "budget_wall_s: ${EQ_WALL_S:-1800}"
  echo "threads: ${EQ_THREADS:-2}"
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

# Only exit 0 is a proof; 2 is no answer, which can hide a real difference
cd "$work"
/usr/bin/time -f '%e s, %M KB' -o time.txt eqcheck --config job.yaml > eq.log 2>&1
status=$?
if [ $status -eq 0 ]; then
  echo "equivalent" > result.txt
else
  echo "not proven (exit $status)" > result.txt
fi
grep -h "Verdict" eq.log
exit $status
