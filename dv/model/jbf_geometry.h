// Exact geometry of beams, transmit and receive paths

#pragma once

#include "jbf_config.h"

namespace jbf {

struct Point {
  double x;
  double z;
};

struct BeamGeometry {
  Point origin;     // fine units
  Point direction;  // unit vector
};

struct Line {
  unsigned frame_index = 0;
  unsigned firing_index = 0;
  unsigned first_beam = 0;
  FiringEntry firing;
  ScanEntry scan;
};

double degrees_to_radians(double degrees);
// Programmed position of an element with its fraction, fine units
Point programmed_position(const Config& config, int element);
// Exact position of an element: the probe's own where it was laid out, else the programmed one
Point element_position(const Config& config, int element);
Point firing_origin(const Config& config, const FiringEntry& firing);
BeamGeometry beam_geometry(const Config& config, const Line& line, unsigned beam);
Point beam_point(const BeamGeometry& beam, double sample);

// Transmit time from the receive time zero to a point, fine units
double transmit_time(const Config& config, const Line& line, const Point& point);
double distance(const Point& a, const Point& b);

}  // namespace jbf
