# KINDS OF TEST
# One kind a line: kind, file list, top, modules started from a random state, options. A % in the
# file list or top stands for the list line's target. A kind with random-start modules is a
# scenario bench: it takes +TEST=<target> and its file list is built once for all its tests.
# Options: seed gives the list's seed also as +SEED, model marks a reference model's self-test,
# which exercises no RTL.
testlist_kinds='
unit    dv/unit/%/files.f   car_%_tb          -                    -
ref     dv/ref/%.f          car_ref_%_tb      -                    model
top     dv/tb/files.f       car_tb            car_top              -
macro   dv/tb/macros.f      car_tb            car_top              -
bin     dv/bin/files.f      car_bin_tb        car_bin_top          -
binref  dv/bin/%.f          car_bin_ref_%_tb  -                    model
sys     dv/sys/files.f      car_sys_tb        car_top,car_bin_top  seed
tex     dv/tex/files.f      car_tex_tb        car_tex_top          seed
texref  dv/tex/%.f          car_tex_ref_%_tb  -                    model
texsys  dv/texsys/files.f   car_texsys_tb     car_top,car_tex_top  seed
'

# Entries of LIST, one a line: name kind target seed known [plusargs..]. A line with fewer fields,
# an unknown kind or a missing file list stops the run.
testlist_entries() {
  awk -v kinds="$testlist_kinds" '
    BEGIN {
      count = split(kinds, rows, "\n")
      for (i = 1; i <= count; i++) {
        if (split(rows[i], field, " ") >= 5) flist[field[1]] = field[2]
      }
    }
    /^[[:space:]]*(#|$)/ { next }
    NF < 5 || !($2 in flist) { print "test list line " NR ": " $0 > "/dev/stderr"; bad = 1; next }
    {
      path = flist[$2]
      gsub(/%/, $3, path)
      if (system("test -f " path) != 0) {
        print "test list line " NR ": kind " $2 " needs " path ", which is missing" > "/dev/stderr"
        bad = 1
        next
      }
      print
    }
    END { exit bad }' "$1"
}

# Sets flist, top, dut (random-start modules, space-separated), scenario, seedarg and model for a
# kind and target. Fails for an unknown kind.
testlist_bench() {
  local row
  row=$(awk -v kind="$1" '$1 == kind' <<<"$testlist_kinds")
  [ -n "$row" ] || return 1
  read -r _ flist top dut options <<<"$row"
  flist=${flist//%/$2}
  top=${top//%/$2}
  if [ "$dut" = - ]; then dut=""; scenario=0; else dut=${dut//,/ }; scenario=1; fi
  seedarg=0
  model=0
  case ",$options," in *,seed,*) seedarg=1 ;; esac
  case ",$options," in *,model,*) model=1 ;; esac
  return 0
}

# Kinds whose testbench takes +TEST=<target>, and the modules that start from a random state
testlist_scenario() {
  testlist_bench "$1" "" && [ "$scenario" = 1 ]
}
