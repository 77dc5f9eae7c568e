#!/usr/bin/env bash
# Draw mutant lines
set -euo pipefail
cd "$(dirname "$0")/../.."

if [[ $# -ne 3 ]]; then
  echo "usage: $0 UNIT COUNT TEST" >&2
  exit 1
fi
unit=$1
count=$2
test=$3
table=dv/mutants/mutants.tsv

# Start the table
if [[ ! -f $table ]]; then
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\twaiver\n' > "$table"
fi
seed=${DRAW_SEED:-$unit-$(wc -l < "$table")}

mapfile -t files < <(find rtl -name "$unit.sv" -o -name "${unit}_*.sv" | sort)
if [[ ${#files[@]} -eq 0 ]]; then
  echo "no RTL files for $unit" >&2
  exit 1
fi

# List every line that takes a fault, with its class and mutated text
list_candidates() {
  python3 - "$@" <<'EOF'
import random
import re
import sys

CONTROL_NAMES = (r"valid|ready|state|busy|full|empty|grant|req|ack|done|pend|stall|hit|miss"
                 r"|push|pop|take|fire|start|flush|sel|last|first|enable|_en\b|_we\b|lock"
                 r"|credit|count|cnt|ptr|head|tail")
SKIP = re.compile(r"^\s*(`|module\b|endmodule\b|package\b|endpackage\b|import\b|parameter\b"
                  r"|localparam\b|typedef\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b"
                  r"|int\b|integer\b|genvar\b|function\b|endfunction\b|task\b|endtask\b)")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b|\$(error|fatal|display)")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*i_rst_n\s*\)\s*begin\b")
# A nonblocking assignment: the first <= after a plain left-hand side
NONBLOCKING = re.compile(r"^\s*\w+(\[(?:[^\[\]]|\[[^\]]*\])*\]|\.\w+)*\s*<=")


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[match.end():index]
            return code[:match.end()] + "!(" + inner + ")" + code[index:]
    return None


def replace_first(pattern, replacement):
    def apply(code):
        nonblocking = NONBLOCKING.match(code)
        for match in re.finditer(pattern, code):
            if not (nonblocking and match.start() == nonblocking.end() - 2):
                return code[:match.start()] + match.expand(replacement) + code[match.end():]
        return None
    return apply


def bump_constant(code):
    for match in re.finditer(r"(?<![\w$])(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b|(?<![\w'\[:$.])(\d+)(?![\w'.:\]])|'([01])\b", code):
        if match.group(1):
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
            value = (int(match.group(4).replace("_", ""), base) + 1) % (1 << width)
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            new = f"{match.group(1)}'{match.group(2)}{match.group(3)}{digits}"
        elif match.group(5):
            new = str(int(match.group(5)) + 1)
        else:
            new = "'" + ("1" if match.group(6) == "0" else "0")
        return code[:match.start()] + new + code[match.end():]
    return None


def hold_register(code):
    match = re.search(r"\b(\w+)_r(\s*(?:\[[^\]]*\])*\s*<=\s*)\1_nxt\b", code)
    if not match:
        return None
    return code[:match.start()] + f"{match.group(1)}_r{match.group(2)}{match.group(1)}_r" + code[match.end():]


OPERATORS = [
    ("invert condition", invert_condition),
    ("== to !=", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", replace_first(r"!=(?!=)", "==")),
    ("&& to ||", replace_first(r"&&", "||")),
    ("|| to &&", replace_first(r"\|\|", "&&")),
    ("< to <=", replace_first(r"(?<![<\-=|])<(?![<=])", "<=")),
    ("<= to <", replace_first(r"(?<![<])<=", "<")),
    ("> to >=", replace_first(r"(?<![>\-=|])>(?![>=])", ">=")),
    (">= to >", replace_first(r"(?<![>])>=", ">")),
    ("+ to -", replace_first(r" \+ ", " - ")),
    ("- to +", replace_first(r" - ", " + ")),
    ("constant by one", bump_constant),
    ("drop negation", replace_first(r"~(?![&|^])|!(?!=)", "")),
    ("hold register", hold_register),
]

for path in sys.argv[1:]:
    in_assertions = 0
    in_comment = False
    in_declaration = False
    reset_depth = 0
    with open(path) as source:
        for number, text in enumerate(source, 1):
            text = text.rstrip("\n")
            stripped = text.strip()

            # Skip comments, assertion blocks and declarations
            if in_comment:
                in_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if re.match(r"`ifndef\s+SYNTHESIS\b", stripped) or (in_assertions and re.match(r"`if", stripped)):
                in_assertions += 1
                continue
            if in_assertions:
                in_assertions -= stripped.startswith("`endif")
                continue
            code = text.split("//", 1)[0].rstrip()

            # Skip reset branches, which only load start values
            if reset_depth == 0 and RESET_BRANCH.search(code):
                reset_depth = 1
                continue
            if reset_depth:
                for token in re.findall(r"\b(begin|end)\b", code):
                    reset_depth += 1 if token == "begin" else -1
                    if reset_depth == 0:
                        break
                continue
            if in_declaration:
                in_declaration = ";" not in code
                continue
            if SKIP.match(code):
                in_declaration = ";" not in code
                continue
            if not code.strip() or "\t" in text or ASSERTION.search(code):
                continue

            # Pick a fault among those that apply, the same each time for this line
            faults = [(name, apply(code)) for name, apply in OPERATORS]
            faults = [(name, new) for name, new in faults if new and new != code]
            if not faults:
                continue
            _, new = random.Random(f"{path}:{number}").choice(faults)
            new_line = (new + text[len(code):]).strip()

            condition = re.search(r"\b(if|case)\b|\?|==|!=|&&|\|\||>=|[^<]<[^<=]", code)
            writes_control = re.match(rf"\s*(assign\s+)?\w*({CONTROL_NAMES})\w*\s*(\[[^\]]*\])*\s*<?=", code)
            kind = "control" if condition or writes_control else "data"
            print("\t".join([kind, path, str(number), stripped, new_line]))
EOF
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# Leave out lines the table already holds
taken=$(awk -F '\t' 'NR > 1 { print $4 ":" $5 }' "$table")
candidates=$(list_candidates "${files[@]}" | awk -F '\t' -v taken="$taken" '
  BEGIN { split(taken, list, "\n"); for (i in list) seen[list[i]] = 1 }
  !(($2 ":" $3) in seen)')

# Draw half of the rows from control lines and the rest from data lines
control_count=$((count / 2))
data_count=$((count - control_count))
drawn=$(
  grep -P '^control\t' <<< "$candidates" | shuf -n "$control_count" --random-source=<(random_source "$seed-control") || true
  grep -P '^data\t' <<< "$candidates" | shuf -n "$data_count" --random-source=<(random_source "$seed-data") || true
)
drawn_count=$(grep -c . <<< "$drawn" || true)
if [[ $drawn_count -lt $count ]]; then
  echo "only $drawn_count of $count lines could be drawn in $unit" >&2
fi

# Number and append the rows
last=$(awk -F '\t' 'NR > 1 { sub(/^m/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")
sort -t $'\t' -k2,2 -k3,3n <<< "$drawn" | grep . | while IFS=$'\t' read -r kind file line old new; do
  last=$((last + 1))
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test"
  echo "drew m$(printf '%02d' "$last") $file:$line ($kind)" >&2
done >> "$table"
