#!/bin/sh
# the simulator and synthesis must be on the path; a missing one fails the run
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null 2>&1 || { echo "missing tool: $tool"; exit 1; }
done
