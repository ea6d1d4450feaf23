#!/usr/bin/env python3
# ============================================================================
# window_scene.py : eyes that sample outside the reverse row window
# ============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import raycast  # noqa: E402

SIZE = 128
REF_FOCAL = 200.0


# Each eye has a shorter focal length than the references, so one eye row spans
# two or more reference rows. Near the rows where the displacement reaches BAND
# the forward warp keeps some source pixels of an eye pixel and drops others,
# and the reverse footprint of the kept code then falls outside the row window.
def window_frame():
    centre = (SIZE - 1) / 2.0
    refs = [raycast.Camera(REF_FOCAL, REF_FOCAL, centre, centre, raycast.rotation(), [x, 0.0, 0.0])
            for x in (-30.0, 30.0)]
    eyes = [raycast.Camera(REF_FOCAL / 2.5, REF_FOCAL / 2.5, centre, centre,
                           raycast.rotation(3.0, 0.0, 0.0), [-30.0, 4.0, 0.0]),
            raycast.Camera(REF_FOCAL / 2.0, REF_FOCAL / 2.0, centre + 3.0, centre - 2.0,
                           raycast.rotation(-2.0, 1.0, 1.5), [28.0, -6.0, 10.0])]
    surfaces = [raycast.Quad([-6000, -6000, 3000], [12000, 0, 0], [0, 12000, 0], 2),
                raycast.Quad([-700, 200, 900], [1200, 0, 0], [250, -120, 1300], 6)]
    surfaces += raycast.box([-120, -150, 1300], [360, 300, 300], 25.0, 12)
    return raycast.Frame(refs + eyes, surfaces, SIZE, SIZE, 600.0, 6000.0)


def main():
    parser = argparse.ArgumentParser(description="Render the reverse window-drop scene.")
    parser.add_argument("--out", required=True, help="case folder to write")
    parser.add_argument("--depth-bits", type=int, default=12)
    args = parser.parse_args()
    raycast.write_case(args.out, [window_frame()], args.depth_bits)
    print("window_scene: one frame of %dx%d" % (SIZE, SIZE))
    return 0


if __name__ == "__main__":
    sys.exit(main())
