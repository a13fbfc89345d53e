# Regression list fields

# Read the fields after byte_err of one regress.list line: known, DEPTH=N,
# REORDER_DEPTH=N and FLIT_DUMP=N. Sets line_status, line_config, the suffix of
# the simulator folder that make test builds for those depths (empty for the
# default one), and line_dump, the flit count to dump and check (empty for none).
# Any other field fails the line.
list_fields() {
  local field depth= reorder=
  line_status=
  line_config=
  line_dump=
  for field in "$@"; do
    case "$field" in
      known) line_status=known ;;
      DEPTH=[0-9]*) depth=${field#DEPTH=} ;;
      REORDER_DEPTH=[0-9]*) reorder=${field#REORDER_DEPTH=} ;;
      FLIT_DUMP=[1-9]*) line_dump=${field#FLIT_DUMP=} ;;
      *) return 1 ;;
    esac
    case "${field#*=}" in
      *[!0-9]*) [ "$field" = known ] || return 1 ;;
    esac
  done
  line_config=${depth:+_d$depth}${reorder:+_r$reorder}
}
