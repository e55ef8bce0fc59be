# Entries of LIST, one a line: name kind target seed known [plusargs..]. A line with fewer fields or
# an unknown kind stops the run.
testlist_entries() {
  awk '
    /^[[:space:]]*(#|$)/ { next }
    NF < 5 || $2 !~ /^(unit|ref|top|macro|bin|binref)$/ { print "test list line " NR ": " $0 > "/dev/stderr"; bad = 1; next }
    { print }
    END { exit bad }' "$1"
}

# Sets flist and top for a kind and target, and dut to the design module that a top-level test
# starts from random state (empty for unit and model tests)
testlist_bench() {
  dut=""
  case "$1" in
    unit) flist="dv/unit/$2/files.f"; top="car_$2_tb" ;;
    ref)  flist="dv/ref/$2.f"; top="car_ref_$2_tb" ;;
    top)  flist="dv/tb/files.f"; top="car_tb"; dut="car_top" ;;
    macro) flist="dv/tb/macros.f"; top="car_tb"; dut="car_top" ;;
    bin)  flist="dv/bin/files.f"; top="car_bin_tb"; dut="car_bin_top" ;;
    binref) flist="dv/bin/$2.f"; top="car_bin_ref_$2_tb" ;;
    *)    return 1 ;;
  esac
}
