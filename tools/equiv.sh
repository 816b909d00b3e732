#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of a routed netlist against the RTL
# ============================================================================

set -eu -o pipefail

for name in EQUIV_DIR EQUIV_TOP EQUIV_FILE_LIST EQUIV_NETLIST EQUIV_LIBS EQUIV_CLOCK \
            EQUIV_WALL; do
  if [ -z "${!name:-}" ]; then
    echo "equiv.sh: $name is not set" >&2
    exit 2
  fi
done

mkdir -p "$EQUIV_DIR/in"
work=$(cd "$EQUIV_DIR" && pwd -P)

# ============================================================================
# Reference
# ============================================================================

lib_args=()
for lib in $EQUIV_LIBS; do
  lib_args+=(--lib "$lib")
done

param_args=()
for param in ${EQUIV_PARAMS:-}; do
  param_args+=(-G "$param")
done

define_args=()
for define in ${EQUIV_DEFINES:-}; do
  define_args+=(-D "$define")
done

# EQUIV_ROOT is the folder that the file list is relative to, which for an
# earlier revision of the RTL is a copy outside the work tree
(cd "${EQUIV_ROOT:-.}" && gatesyn ref --top "$EQUIV_TOP" "${lib_args[@]}" "${define_args[@]}" \
  "${param_args[@]}" --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$EQUIV_FILE_LIST")

# eqcheck refuses inputs in its working folder and paths through links
cp "$EQUIV_NETLIST" "$work/in/netlist.v"

# ============================================================================
# Job
# ============================================================================

quoted_libs=$(printf "'%s', " $EQUIV_LIBS)
# The stages of synthesis guide the search, so they are written below in/.
# EQUIV_STAGES names them where they were written for another check.
if [ -n "${EQUIV_STAGES:-}" ] && [ ! -d "$work/in/stages" ]; then
  cp -r "$EQUIV_STAGES" "$work/in/stages"
fi
hints=""
if [ -d "$work/in/stages" ]; then
  hints="hints: ['in/stages']"
fi

cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['$EQUIV_CLOCK']
$hints
budget_wall_s: $EQUIV_WALL
threads: ${EQUIV_THREADS:-1}
report_json: report.json
log_file: eqcheck.log
EOF

# ============================================================================
# Proof
# ============================================================================

# Only exit 0 is a pass. Exit 2 means no answer, which may hide a real fault.
cd "$work"
status=0
eqcheck --config job.yaml || status=$?
echo "eqcheck exit $status"
exit $status
