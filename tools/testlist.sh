# Entries of LIST, one a line: name kind target seed known [plusargs..]. A line with fewer fields or
# an unknown kind stops the run.
testlist_entries() {
  awk '
    /^[[:space:]]*(#|$)/ { next }
    NF < 5 || $2 !~ /^(unit|ref|top|macro|bin|binref|sys|tex|texref|texsys)$/ { print "test list line " NR ": " $0 > "/dev/stderr"; bad = 1; next }
    { print }
    END { exit bad }' "$1"
}

# Sets flist and top for a kind and target
testlist_bench() {
  case "$1" in
    unit) flist="dv/unit/$2/files.f"; top="car_$2_tb" ;;
    ref)  flist="dv/ref/$2.f"; top="car_ref_$2_tb" ;;
    top)  flist="dv/tb/files.f"; top="car_tb" ;;
    macro) flist="dv/tb/macros.f"; top="car_tb" ;;
    bin)  flist="dv/bin/files.f"; top="car_bin_tb" ;;
    binref) flist="dv/bin/$2.f"; top="car_bin_ref_$2_tb" ;;
    sys)  flist="dv/sys/files.f"; top="car_sys_tb" ;;
    tex)  flist="dv/tex/files.f"; top="car_tex_tb" ;;
    texref) flist="dv/tex/$2.f"; top="car_tex_ref_$2_tb" ;;
    texsys) flist="dv/texsys/files.f"; top="car_texsys_tb" ;;
    *)    return 1 ;;
  esac
}

# Kinds whose testbench takes +TEST=<target>, and the modules that start from a random state
testlist_scenario() {
  case "$1" in
    top|macro) dut=car_top ;;
    bin)       dut=car_bin_top ;;
    sys)       dut="car_top car_bin_top" ;;
    tex)       dut=car_tex_top ;;
    texsys)    dut="car_top car_tex_top" ;;
    *)         return 1 ;;
  esac
}
