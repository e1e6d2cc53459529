# Sourced by CI: the team's tools must be on PATH, or the checks that use them fail.
for tool in gatesyn poppy; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    return 1
  fi
done
