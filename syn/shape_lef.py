#!/usr/bin/env python3
"""Abstract of one tile-group shape for the block timing, from its timing model."""
import math
import re
import sys

model, lef = sys.argv[1], sys.argv[2]
text = open(model).read()
cell = re.search(r'cell\s*\("([^"]+)"\)', text)
area = re.search(r'area\s*:\s*([0-9.]+)', text)
if not cell or not area:
    sys.exit(f"shape_lef: no cell or area in {model}")
pins = re.findall(r'pin\("([^"]+)"\)\s*\{\s*direction\s*:\s*(\w+)', text)
if not pins:
    sys.exit(f"shape_lef: no pins in {model}")

# Size a square macro from the model's area and spread the pins on its left edge
# Only the block timing reads this abstract, so the placement of pins is immaterial.
side = max(math.sqrt(float(area.group(1))), 0.048 * (len(pins) + 1))
side = math.ceil(side / 0.054) * 0.054
lines = ['VERSION 5.7 ;', 'BUSBITCHARS "[]" ;', f'MACRO {cell.group(1)}', '  CLASS BLOCK ;',
         f'  FOREIGN {cell.group(1)} 0 0 ;', f'  SIZE {side:.3f} BY {side:.3f} ;']
for index, (name, direction) in enumerate(pins):
    y = 0.048 * index
    lines += [f'  PIN {name}', f'    DIRECTION {direction.upper()} ;', '    USE SIGNAL ;', '    PORT',
              '      LAYER M4 ;', f'      RECT 0.000 {y:.3f} 0.024 {y + 0.024:.3f} ;', '    END',
              f'  END {name}']
lines += [f'END {cell.group(1)}', '', 'END LIBRARY']
open(lef, 'w').write('\n'.join(lines) + '\n')
print(f"shape_lef: {cell.group(1)} with {len(pins)} pins")
