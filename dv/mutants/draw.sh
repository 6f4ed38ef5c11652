#!/usr/bin/env bash
set -euo pipefail

usage="usage: dv/mutants/draw.sh SEED COUNT [TABLE [UNIT_PATTERN]]"
seed=${1:?$usage}
count=${2:?$usage}
export table=$(realpath "${3:-$(dirname "$0")/table.csv}")
pattern=${4:-.}
cd "$(dirname "$0")/../../rtl"

# unit, the test a new row names until one is chosen by hand, and the unit's sources
units="bcr_ingress unit/ingress/random_1 bcr_ingress bcr_delay_line
bcr_pow4 unit/xcorr/basic bcr_pow4 bcr_xcorr_csa bcr_xcorr_acc
bcr_xcorr unit/xcorr/basic bcr_xcorr bcr_xcorr_mac
bcr_solve unit/solve/mixed_1 bcr_solve bcr_solve_dot bcr_solve_fifo bcr_solve_pass bcr_solve_queue
bcr_nco unit/nco/random bcr_nco bcr_nco_lut bcr_nco_phase bcr_nco_rot bcr_side_pipe
bcr_cpe unit/cpe/mixed bcr_cpe bcr_cordic bcr_cpe_delay bcr_cpe_pow4 bcr_cpe_track bcr_cpe_wsum
bcr_sync unit/sync/mixed bcr_sync bcr_sync_corr
bcr_egress unit/egress/random bcr_egress bcr_egress_slots
bcr_regs top/apb_regs bcr_regs
bcr_eq_ingress eq/unit/ingress/random_1 bcr_eq_ingress bcr_eq_ingress_store
bcr_eq_foe eq/unit/foe/random_1 bcr_eq_foe bcr_eq_foe_term
bcr_eq_cov eq/unit/cov/random_a bcr_eq_cov bcr_eq_cov_dot bcr_eq_cov_target
bcr_eq_gj eq/unit/gj/random_1 bcr_eq_gj bcr_eq_gj_row bcr_eq_gj_recip
bcr_eq_taps eq/unit/taps/random_1 bcr_eq_taps
bcr_eq_solve eq/unit/solve/mixed_1 bcr_eq_solve bcr_eq_sched bcr_eq_table
bcr_eq_fir eq/unit/fir/random bcr_eq_fir bcr_eq_fir_lane
bcr_eq_regs eq/unit/regs/all bcr_eq_regs
bcr_tr_ingress tr/unit/ingress/l16/random_1 bcr_tr_ingress
bcr_tr_detect tr/unit/detect/l16/random_1 bcr_tr_detect bcr_tr_detect_corr bcr_tr_detect_decide bcr_tr_detect_energy bcr_tr_detect_max bcr_tr_detect_square bcr_tr_detect_sum
bcr_tr_timing tr/unit/timing/l16/cases_1 bcr_tr_timing bcr_tr_timing_csa bcr_tr_timing_engine bcr_tr_timing_gain bcr_tr_timing_queue bcr_tr_timing_tone
bcr_tr_interp tr/unit/interp/l16/spec_1 bcr_tr_interp bcr_tr_interp_coef bcr_tr_interp_lane
bcr_tr_egress tr/unit/egress/l16/random_1 bcr_tr_egress
bcr_tr_regs tr/unit/regs/l16/rand_init bcr_tr_regs"

words='state|count|cnt|ptr|addr|index|idx|seq|level|credit|pending|occupancy|slot|sel|valid|ready'
words+='|en|we|owed|open|busy|full|empty|ev|lanes|wr|rd'
export control="(^|[_.])($words)([_.[]|\$)"
export target='^(assign )?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])* <?= '

# candidate lines, up to the checks at the end of each module and not yet in the table
candidates() {
  while read -r unit test modules; do
    awk -v unit="$unit" -v test="$test" '
      FILENAME == ENVIRON["table"] { rows[FNR] = $0; next }
      FNR == 1 { done = 0 }
      /^[ \t]*(\/\/ check|initial|property|`ifdef FORMAL|`ifndef SYNTHESIS)/ { done = 1 }
      done { next }
      {
        text = $0
        sub(/[ \t]*\/\/.*/, "", text)
        sub(/^[ \t]+/, "", text)
        if (text ~ /unused/) next
        if (text ~ /^(end else )?(else )?if \(.*\) begin$/) kind = "control"
        else if (text ~ ENVIRON["target"] && text ~ /;$/) {
          name = text
          sub(/^assign /, "", name)
          sub(/[ [].*/, "", name)
          kind = name ~ ENVIRON["control"] ? "control" : "datapath"
        } else next
        for (row in rows) if (index(rows[row], "," FILENAME ",") && index(rows[row], text)) next
        printf "%s\t%s\t%s\t%s\t%d\t%s\n", kind, unit, test, FILENAME, FNR, text
      }' "$table" $(printf '%s.sv ' $modules)
  done < <(grep -E "^($pattern)" <<<"$units")
}

# operators, each a sed script that changes the first place it finds
declare -A rules=(
  [compare]='s/ == / != /;t;s/ != / == /;t;s/ < / >= /;t;s/ >= / < /;t;s/ > / <= /;t;s/ <= / > /'
  [arith]='s/ \+ / - /;t;s/ - / + /'
  [constant]="s/([0-9]+'[bdh])0\b/\11/;t;s/([0-9]+'[bdh])1\b/\10/;t;s/'0\b/'1/;t;s/'1\b/'0/;t;
    s/(^|[ (])0([ );,]|\$)/\11\2/;t;s/(^|[ (])1([ );,]|\$)/\10\2/"
  [complement]='s/!([A-Za-z_(])/\1/;t;s/if \((.*)\) begin$/if (!(\1)) begin/'
  [select]="s/\[0\]/[1]/;t;s/\[1\]/[0]/;t;s/\[([A-Za-z_][A-Za-z0-9_]*)\]/['0]/"
)

# a seed stream for shuf, from a hash so that similar seeds give unrelated draws
stream() {
  yes "$(printf '%s' "$1" | sha256sum | cut -c 1-64)"
}

# a control assignment may also be complemented as a whole
fault() {
  local script=${rules[$1]}
  if [[ $1 == complement && $2 == control ]]; then
    script+=';t;s/^(.*);$/!(\1);/'
  fi
  sed -E "$script" <<<"$3"
}

quote() {
  if [[ $1 == *[,\"]* ]]; then printf '"%s"' "${1//\"/\"\"}"; else printf '%s' "$1"; fi
}

drawn=$(candidates)

# half of the rows in control lines, each kind drawn across all units, and a line on which no
# operator applies is passed over
last=$(tail -n +2 "$table" | cut -d, -f1 | tr -dc '0-9\n' | sort -n | tail -n 1)
number=$((10#${last:-0}))
for kind in control datapath; do
  share=$((count / 2))
  if [[ $kind == datapath ]]; then
    share=$((count - share))
  fi
  mapfile -t order < <(grep "^$kind" <<<"$drawn" | shuf --random-source=<(stream "$seed:$kind"))
  for entry in "${order[@]}"; do
    if ((share == 0)); then
      break
    fi
    IFS=$'\t' read -r _ unit test file line text <<<"$entry"
    head=$(grep -oE "$target" <<<"$text" || true)
    rest=${text#"$head"}
    options=()
    for operator in compare arith constant complement select; do
      if [[ $head$(fault "$operator" "$kind" "$rest") != "$text" ]]; then
        options+=("$operator")
      fi
    done
    if ((${#options[@]} == 0)); then
      continue
    fi
    operator=$(printf '%s\n' "${options[@]}" |
      shuf -n 1 --random-source=<(stream "$seed:$file:$line"))
    new=$head$(fault "$operator" "$kind" "$rest")
    share=$((share - 1))
    number=$((number + 1))
    printf 'm%02d,%s,%s,%s,%s,%s,%s,%s,%s,,\n' "$number" "$unit" "$kind" "$file" "$line" \
      "$operator" "$(quote "$text")" "$(quote "$new")" "$test" | tee -a "$table"
  done
  if ((share > 0)); then
    echo "error: $share $kind lines short" >&2
    exit 1
  fi
done
