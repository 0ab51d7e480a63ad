#!/usr/bin/env bash
# Mutant equivalence check
set -uo pipefail

# The design is in FOLDER/gold and the mutant in FOLDER/gate, each with the named sources. The exit
# code is the checker's own: 0 equivalent, 1 not equivalent, 2 no answer, above 2 no run.

flow_env=$1 folder=$2 top=$3
shift 3
budget=${EQ_MUTANT_WALL_S:-600}
threads=${EQ_MUTANT_THREADS:-2}

set -f
. "$flow_env"
cd "$folder" || exit 5
rm -rf in && mkdir in

# Synthesize the mutant with the stages that guide the checker. The RAM wrappers take the macros, as in
# layout, so a mutant inside a wrapper's model must not come here.
echo "mutant_eq: synthesis of the mutated $top"
gatesyn --top "$top" $(for lib in $WC_LIB_FILES; do printf -- '--lib %s ' "$lib"; done) \
  -D BHR_USE_MACROS --same-polarity --threads "$threads" --stages "$PWD/in/stages" -o in/net.v \
  $(for source in "$@"; do printf 'gate/%s ' "$source"; done) > synth.log 2>&1 \
  || { tail -5 synth.log; echo "mutant_eq: synthesis failed"; exit 5; }

# Write the reference of the unmutated RTL
gatesyn ref --top "$top" $(for lib in $WC_LIB_FILES; do printf -- '--lib %s ' "$lib"; done) \
  -D BHR_USE_MACROS -o in/ref.v --findings in/findings.txt \
  $(for source in "$@"; do printf 'gold/%s ' "$source"; done) > ref.log 2>&1 \
  || { tail -5 ref.log; echo "mutant_eq: no reference"; exit 5; }

# Prove the mutant a safe replacement of the design, registers free
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(for lib in $WC_LIB_FILES; do printf "'%s', " "$lib"; done | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
} > job.yaml
echo "mutant_eq: equivalence check, at most $budget s"
start=$(date +%s)
status=0
eqcheck --config job.yaml > eq.log 2>&1 || status=$?
grep -o 'Verdict: .*' eq.log | cut -c1-200
echo "mutant_eq: exit $status after $(( $(date +%s) - start )) s"
exit $status
