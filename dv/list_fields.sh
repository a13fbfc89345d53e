# Regression list fields

# Read the fields after byte_err of one regress.list line: known, DEPTH=N,
# REORDER_DEPTH=N, MACROS=1 and FLIT_DUMP=N. Sets line_status, line_depth,
# line_reorder, line_macros, line_config, the suffix of the simulator folder
# that make test builds for those settings (empty for the default one),
# line_args, the Verilator arguments of those settings, and line_dump, the flit
# count to dump and check (empty for none). Any other field fails the line.
list_fields() {
  local field macro_src
  line_status=
  line_depth=
  line_reorder=
  line_macros=
  line_config=
  line_args=
  line_dump=
  for field in "$@"; do
    case "$field" in
      known) line_status=known ;;
      DEPTH=[0-9]*) line_depth=${field#DEPTH=} ;;
      REORDER_DEPTH=[0-9]*) line_reorder=${field#REORDER_DEPTH=} ;;
      MACROS=1) line_macros=1 ;;
      FLIT_DUMP=[1-9]*) line_dump=${field#FLIT_DUMP=} ;;
      *) return 1 ;;
    esac
    case "${field#*=}" in
      *[!0-9]*) [ "$field" = known ] || return 1 ;;
    esac
  done
  line_config=${line_depth:+_d$line_depth}${line_reorder:+_r$line_reorder}${line_macros:+_m}
  line_args=${line_depth:+ -GLinkDepth=$line_depth}${line_reorder:+ -GLinkReorderDepth=$line_reorder}
  if [ -n "$line_macros" ]; then
    macro_src=("${BASH_SOURCE[0]%/*}"/macro/*.sv)
    line_args="$line_args -DBRY_ASAP7_MACROS ${macro_src[*]}"
  fi
  line_args=${line_args# }
}

# Print every simulator setting that a list names, one a line, as DEPTH=N,
# REORDER_DEPTH=N and MACROS=1 joined by a comma
list_configs() {
  local name kind seed flit_err byte_err fields setting
  while read -r name kind seed flit_err byte_err fields; do
    case "$name" in '' | \#*) continue ;; esac
    # shellcheck disable=SC2086
    if [ -z "$byte_err" ] || ! list_fields $fields; then
      echo "list_fields: unparsed line in $1: $name $kind $seed $flit_err $byte_err $fields" >&2
      return 1
    fi
    [ -n "$line_config" ] || continue
    setting=${line_depth:+DEPTH=$line_depth}
    setting=$setting${line_reorder:+${setting:+,}REORDER_DEPTH=$line_reorder}
    setting=$setting${line_macros:+${setting:+,}MACROS=1}
    echo "$setting"
  done < "$1"
}

# Give make the simulator folder suffix or the Verilator arguments of some
# fields, or the simulator settings of a list, when run rather than sourced
if [ "${BASH_SOURCE[0]}" = "$0" ]; then
  case "${1:-}" in
    --suffix)
      shift
      list_fields "$@" || { echo "list_fields: bad simulator setting: $*" >&2; exit 1; }
      echo "$line_config"
      ;;
    --args)
      shift
      list_fields "$@" || { echo "list_fields: bad simulator setting: $*" >&2; exit 1; }
      echo "$line_args"
      ;;
    --configs)
      [ -f "${2:-}" ] || { echo "list_fields: no list ${2:-}" >&2; exit 1; }
      configs=$(list_configs "$2") || exit 1
      [ -z "$configs" ] || sort -u <<< "$configs"
      ;;
    *)
      echo "usage: $0 --suffix|--args [DEPTH=N] [REORDER_DEPTH=N] [MACROS=1] | --configs LIST" >&2
      exit 1
      ;;
  esac
fi
