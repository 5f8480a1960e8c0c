# =============================================================================
# known_failures.sh : lookup of the known-failures list
# =============================================================================
# Sourced by the test runners.

# Prints the failure pattern of a listed name and returns 0, or returns 1
# when the name is not listed
known_pattern() {
  local file=$1 name=$2
  [ -f "$file" ] || return 1
  sed -e 's/[[:space:]]*#.*//' "$file" | awk -v name="$name" '
    $1 == name { sub(/^[[:space:]]*[^[:space:]]+[[:space:]]*/, ""); print; found = 1; exit }
    END { exit !found }'
}

# A failure is the listed one only when it left at least one failure line
# and every such line matches the pattern. An entry without a pattern
# matches no failure.
fails_as_listed() {
  local pattern=$1 lines=$2
  [ -n "$pattern" ] && [ -n "$lines" ] || return 1
  ! grep -Ev -- "$pattern" <<<"$lines" | grep -q .
}
