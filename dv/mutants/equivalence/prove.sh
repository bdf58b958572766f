#!/usr/bin/env bash
# =============================================================================
# prove.sh : eqy proof that a mutant leaves its module unchanged
# =============================================================================
# Usage: prove.sh ID OLD_TEXT GOLD_ROOT GATE_ROOT WORK_DIR
# Exits 0 only when eqy proves every partition of the module equivalent.
set -euo pipefail

id=$1
old=$2
gold_root=$3
gate_root=$4
work=$5
table=$(cd "$(dirname "$0")" && pwd)/equiv.tsv

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "prove: $id has no row in $table"
  exit 1
fi
IFS=$'\t' read -r _ module params unmatched proved_text <<<"$row"
if [[ $proved_text != "$old" ]]; then
  echo "prove: the old text of $id is not the text that was proved"
  exit 1
fi

# Sources of one tree, in the order of rtl/pdc.f
design_script() {
  local root=$1 includes=() sources=() line overrides=()
  while IFS= read -r line; do
    line=${line//\$\{PDC_ROOT\}/$root}
    case $line in
      +incdir+*) includes+=(-I "${line#+incdir+}") ;;
      *.sv) sources+=("$line") ;;
    esac
  done <"$root/rtl/pdc.f"
  [[ $params == - ]] || for p in $params; do overrides+=(-G "$p"); done
  echo "read_slang ${includes[*]} ${sources[*]} --top $module ${overrides[*]}"
  echo "prep -top $module"
  echo "memory_map"
  echo "flatten"
  echo "opt_clean"
}

mkdir -p "$work"
config=$work/$id.eqy
{
  echo "[gold]"
  design_script "$gold_root"
  echo
  echo "[gate]"
  design_script "$gate_root"
  echo
  echo "[match *]"
  [[ $unmatched == - ]] || for net in $unmatched; do echo "gold-nomatch $net"; done
  echo
  # One partition per matched net rather than per bit
  echo "[collect *]"
  echo "join *"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
} >"$config"

cd "$work"
eqy -f -j "${EQY_JOBS:-2}" -d "$id" "$config"
grep -q "Successfully proved designs equivalent" "$id/logfile.txt"
