#!/usr/bin/env bash
# Print the sources named by a Verilog file list, one absolute path a line.
# -F resolves paths against the folder of the list that names them, -f against
# the current folder, as slang and Verilator do.
set -euo pipefail

expand() {
  local list=$1
  local base mode="" word
  base=$(cd "$(dirname "$list")" && pwd)

  for word in $(sed -e 's://.*$::' "$list"); do
    case $mode in
      F)
        mode=""
        case $word in /*) expand "$word" ;; *) expand "$base/$word" ;; esac
        continue
        ;;
      f)
        mode=""
        case $word in /*) expand "$word" ;; *) expand "$PWD/$word" ;; esac
        continue
        ;;
    esac

    case $word in
      -F) mode=F ;;
      -f) mode=f ;;
      -* | +*)
        echo "filelist.sh: $list: option $word is not supported" >&2
        exit 1
        ;;
      /*) echo "$word" ;;
      *) echo "$base/$word" ;;
    esac
  done

  if [ -n "$mode" ]; then
    echo "filelist.sh: $list: -$mode without a file" >&2
    exit 1
  fi
}

expand "$1"
