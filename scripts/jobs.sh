# Shared by the check scripts, which write their work as a makefile and run it here.
# Started from make -j, the makefile joins that make's job slots instead of taking its own.
run_jobs() {
  local makefile=$1 jobs=$2
  if [[ ${MAKEFLAGS:-} == *jobserver* ]]; then
    make -s -k -f "$makefile" all
  else
    make -s -k -j "$jobs" -f "$makefile" all
  fi
}

# Bytes of source behind a file list, as a rough cost for ordering the work
list_bytes() {
  local list=$1 total=0 entry
  while read -r entry; do
    case "$entry" in
      -f\ *) total=$((total + $(list_bytes "${entry#-f }"))) ;;
      +* | -* | \#* | '') ;;
      *) [ -f "$entry" ] && total=$((total + $(stat -c %s "$entry"))) ;;
    esac
  done < "$list"
  echo "$total"
}
