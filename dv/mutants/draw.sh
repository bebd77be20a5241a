#!/usr/bin/env bash
# usage: draw.sh                        draw the first 30 rows, from the units without the packages
#        draw.sh --add N [--since REV]  append N rows on lines not drawn before, or only on lines added since REV
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
rows=$(grep -cv '^#' "$table" 2>/dev/null || true)
rows=${rows:-0}
last=$(grep -v '^#' "$table" 2>/dev/null | cut -f1 | sed 's/^m0*//' | sort -n | tail -n 1 || true)
last=${last:-0}
since=
if [[ ${1:-} == --add ]]; then
  count=${2:?usage: draw.sh --add N [--since REV]}
  if [[ ${3:-} == --since ]]; then
    since=${4:?usage: draw.sh --add N --since REV}
    git rev-parse --verify --quiet "$since^{commit}" >/dev/null || { echo "draw.sh: $since is not a commit" >&2; exit 1; }
  elif [[ -n ${3:-} ]]; then
    echo "usage: draw.sh --add N [--since REV]" >&2
    exit 1
  fi
elif [[ $# -eq 0 ]]; then
  count=30
  if ((rows > 0)); then
    echo "draw.sh: $table already holds $rows rows, lines are drawn once (use --add N for more)" >&2
    exit 1
  fi
else
  echo "usage: draw.sh [--add N]" >&2
  exit 1
fi

# the coreutils manual's seeded byte stream, so every draw can be repeated
stream() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

read -r -d '' operators <<'PY' || true
import re, sys

CONTROL = re.compile(r"\b(if|case|casez|unique|priority)\b|(?<![A-Za-z0-9])(state|valid|ready|freeze|frozen|stall|enable|en|"
                     r"last|first|start|mark|swap|commit|pending|count|ptr|bank|flag|busy|full|empty|push|pop|irq|done|"
                     r"sel|skip)(?![A-Za-z0-9])")
SKIP = re.compile(r"^(module|endmodule|import|input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|"
                  r"typedef|genvar|generate|endgenerate|function|endfunction|task|endtask|for|always_ff|always_comb|"
                  r"always_latch|case|casez|unique|priority|endcase)\b")
ASSIGN = re.compile(r"^((?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(?:<=|=)\s*)(.+);$")
SWAPS = [("eq", " == ", " != "), ("eq", " != ", " == "), ("rel", " <= ", " < "), ("rel", " < ", " <= "),
         ("rel", " >= ", " > "), ("rel", " > ", " >= "), ("arith", " + ", " - "), ("arith", " - ", " + "),
         ("logic", " && ", " || "), ("logic", " || ", " && "), ("logic", " & ", " | "), ("logic", " | ", " & ")]


def split(text):
    # head stays, body is the expression the operators may touch
    m = ASSIGN.match(text)
    if m and ": " not in m.group(1) and not m.group(1).rstrip().endswith(("==", "!=", ">=")):
        return m.group(1), m.group(2), ";", True
    m = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?)$", text)
    if m:
        return m.group(1), m.group(2), m.group(3), False
    m = re.match(r"^(\.\w+\s*\()(.*)(\),?)$", text)
    if m:
        return m.group(1), m.group(2), m.group(3), False
    return None


def options(text):
    parts = split(text)
    if not parts:
        return []
    head, body, tail, assignment = parts
    found = []
    for name, old, new in SWAPS:
        if old in body:
            found.append((name, head + body.replace(old, new, 1) + tail))
    if head.lstrip().startswith(("if", "else", "end")) and "if" in head:
        found.append(("invert", head + "!(" + body + ")" + tail))
    m = re.search(r"(\d+)'([bdh])([0-9a-fA-F]+)", body)
    if m:
        width, base, digits = m.groups()
        value = (int(digits, {"b": 2, "d": 10, "h": 16}[base]) + 1) % (1 << int(width))
        literal = f"{width}'{base}" + {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        found.append(("constant", head + body[:m.start()] + literal + body[m.end():] + tail))
    else:
        m = re.search(r"(?<![\w'.$\[:])(\d+)(?![\w'.\]:])", body)
        if m:
            found.append(("constant", head + body[:m.start()] + str(int(m.group(1)) + 1) + body[m.end():] + tail))
    if assignment:
        found.append(("stuck", head + "'0" + tail))
        found.append(("stuck", head + "'1" + tail))
    return [(name, new) for name, new in found if new != text]


def candidates(paths):
    for path in paths:
        depth = 0
        for number, raw in enumerate(open(path), 1):
            text = raw.split("//")[0].strip()
            if re.match(r"`if(n)?def\b", text):
                depth += 1
            elif text.startswith("`endif"):
                depth -= 1
            if depth or not text or text.startswith("`") or SKIP.match(text) or not options(text):
                continue
            kind = "control" if CONTROL.search(text) else "datapath"
            print(f"{kind}\t{path}\t{number}\t{text}")


if sys.argv[1] == "candidates":
    candidates(sys.argv[2:])
else:
    for name, new in options(sys.argv[2]):
        print(f"{name}\t{new}")
PY

mapfile -t sources < <(ls rtl/hsd_*.sv | grep -v '_pkg\.sv$')
((${#sources[@]})) || { echo "draw.sh: no rtl/hsd_*.sv units to draw from" >&2; exit 1; }

# lines drawn before stay out, and with --since only the lines added since then stay in
drawn=$(grep -v '^#' "$table" 2>/dev/null | cut -f2,3 || true)
added=
if [[ -n $since ]]; then
  added=$(git diff -U0 "$since" -- "${sources[@]}" | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ { split($3, range, ","); first = substr(range[1], 2); count = (range[2] == "") ? 1 : range[2]
            for (i = 0; i < count; i++) print file "\t" first + i }')
  [[ -n $added ]] || { echo "draw.sh: no unit line was added since $since" >&2; exit 1; }
fi
pool=$(python3 -c "$operators" candidates "${sources[@]}" \
  | DRAWN=$drawn ADDED=$added SINCE=$since awk -F'\t' '
      BEGIN { n = split(ENVIRON["DRAWN"], d, "\n"); for (i = 1; i <= n; i++) seen[d[i]] = 1
              n = split(ENVIRON["ADDED"], a, "\n"); for (i = 1; i <= n; i++) fresh[a[i]] = 1 }
      !(($2 "\t" $3) in seen) && (ENVIRON["SINCE"] == "" || ($2 "\t" $3) in fresh)')

control=$((count / 2))
picked=$({
  grep $'^control\t' <<<"$pool" | shuf -n "$control" --random-source=<(stream "hsd-control-$last") || true
  grep $'^datapath\t' <<<"$pool" | shuf -n $((count - control)) --random-source=<(stream "hsd-datapath-$last") || true
})
got=$(grep -c . <<<"$picked" || true)
if ((got < count)); then
  echo "draw.sh: only $got of $count lines found (control and datapath need $control and $((count - control)))" >&2
  exit 1
fi

if [[ ! -s $table ]]; then
  {
    echo "# Deliberate faults for mutation testing. Each row is a one-line bug that dv/mutants/run.sh plants in a"
    echo "# copy of rtl/ under build/mutants/, never in rtl/ itself. The named test must fail on it."
    echo "# status is open, or equivalent: REASON, or waived: REASON (two rows at most)."
    printf '# id\tfile\tline\told\tnew\ttest\tstatus\tkind\n'
  } >"$table"
fi

id=$last
while IFS=$'\t' read -r kind file line text; do
  id=$((id + 1))
  faults=$(python3 -c "$operators" options "$text")
  operator=$(cut -f1 <<<"$faults" | sort -u | shuf -n 1 --random-source=<(stream "hsd-operator-$id"))
  choice=$(grep "^$operator"$'\t' <<<"$faults" | shuf -n 1 --random-source=<(stream "hsd-variant-$id"))
  printf 'm%02d\t%s\t%s\t%s\t%s\t\topen\t%s\n' "$id" "$file" "$line" "$text" "${choice#*$'\t'}" "$kind" >>"$table"
done <<<"$picked"
echo "draw.sh: $count rows added to $table"
