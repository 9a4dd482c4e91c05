#!/usr/bin/env python3
"""Plant one mutant: replace the old text by the new one on its line."""
import sys
from pathlib import Path

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = Path(path).read_text().splitlines(keepends=True)

# The line may have moved since the draw, so look a little around it
for offset in [0] + [d for k in range(1, 41) for d in (k, -k)]:
    index = line - 1 + offset
    if 0 <= index < len(lines) and lines[index].strip() == old:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + "\n"
        Path(path).write_text("".join(lines))
        print(f"{path}:{index + 1}")
        sys.exit(0)

# Further away, the text must stand on exactly one line of the file
matches = [i for i, text in enumerate(lines) if text.strip() == old]
if len(matches) == 1:
    index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    Path(path).write_text("".join(lines))
    print(f"{path}:{index + 1}")
    sys.exit(0)

print(f"line gone: {old}", file=sys.stderr)
sys.exit(1)
