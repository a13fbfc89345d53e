# Regression list fields

# Read the fields after byte_err of one regress.list line: known, DEPTH=N and
# REORDER_DEPTH=N. Sets line_status and line_config, the suffix of the simulator
# folder that make test builds for those depths (empty for the default one).
list_fields() {
  local field depth= reorder=
  line_status=
  line_config=
  for field in "$@"; do
    case "$field" in
      known) line_status=known ;;
      DEPTH=[0-9]*) depth=${field#DEPTH=} ;;
      REORDER_DEPTH=[0-9]*) reorder=${field#REORDER_DEPTH=} ;;
      *) return 1 ;;
    esac
  done
  line_config=${depth:+_d$depth}${reorder:+_r$reorder}
}
