// Coverage builds only: the test plan's cover points, bound into pyl2_top
pyl2_cover_points.sv
