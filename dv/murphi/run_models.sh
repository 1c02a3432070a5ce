#!/usr/bin/env bash
# ============================================================================
# run_models.sh : build and run the Murphi protocol models
# ============================================================================
set -euo pipefail

script_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo_root="$(cd "${script_dir}/../.." && pwd)"
out_dir="${1:-${repo_root}/build/model}"

# The cut-off of each checker can be raised for larger configurations
time_limit=${MODEL_TIME_LIMIT:-300}
threads=2

# Model files after the output folder, the issue engine's two by default
if (($# > 1)); then
  sources=("${@:2}")
else
  sources=("${script_dir}/yws_ldst_replay.m" "${script_dir}/yws_scoreboard.m")
fi
models=()
for source in "${sources[@]}"; do
  models+=("$(basename "${source}" .m)")
done

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------

missing=0
for tool in rumur cc timeout; do
  if ! command -v "${tool}" > /dev/null 2>&1; then
    echo "run_models: ${tool} not found" >&2
    missing=1
  fi
done
if [[ ${missing} -ne 0 ]]; then
  echo "0 passed, ${#models[@]} failed"
  exit 1
fi

mkdir -p "${out_dir}"

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------

passed=0
failed=0

for index in "${!models[@]}"; do
  model=${models[index]}
  source_file=${sources[index]}
  c_file="${out_dir}/${model}.c"
  checker="${out_dir}/${model}"
  log="${out_dir}/${model}.log"
  result="PASS"

  if ! rumur --threads "${threads}" --deadlock-detection stuttering \
       --output "${c_file}" "${source_file}" > "${out_dir}/${model}.rumur.log" 2>&1; then
    result="FAIL (rumur)"
  elif ! cc -O2 -mcx16 -o "${checker}" "${c_file}" -lpthread \
       > "${out_dir}/${model}.cc.log" 2>&1; then
    result="FAIL (cc)"
  else
    start=$(date +%s)
    status=0
    timeout "${time_limit}" "${checker}" > "${log}" 2>&1 || status=$?
    elapsed=$(( $(date +%s) - start ))

    # the checker exits non-zero on an error, a deadlock or a liveness failure
    if [[ ${status} -eq 124 ]]; then
      result="FAIL (cut off at ${time_limit} s)"
    elif [[ ${status} -ne 0 ]]; then
      reason=$(grep -m1 -A2 "error trace for the error" "${log}" | sed -n '3p' | sed 's/^[[:space:]]*//')
      result="FAIL (${reason:-exit ${status}})"
    elif ! grep -q "No error found." "${log}"; then
      result="FAIL (no verdict)"
    fi
  fi

  explored=$(grep -o '[0-9]* states, [0-9]* rules fired' "${log}" 2> /dev/null || true)
  printf '%-32s %-40s %s %s\n' "${model}" "${result}" "${explored:-}" \
    "${elapsed:+in ${elapsed} s}"

  if [[ "${result}" == "PASS" ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  unset elapsed
done

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
