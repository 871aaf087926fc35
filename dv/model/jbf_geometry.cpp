// Exact geometry of beams, transmit and receive paths

#include "jbf_geometry.h"

#include <cmath>

namespace jbf {

double degrees_to_radians(double degrees) { return degrees * M_PI / 180.0; }

double distance(const Point& a, const Point& b) { return std::hypot(a.x - b.x, a.z - b.z); }

// Split a position into the nearest whole fine unit and a signed fraction, as ELEMENT_X holds it
static void program_coordinate(double fine, int32_t* whole, int8_t* fraction) {
  int64_t steps = std::llround(std::ldexp(fine, kElementFractionBits));
  int64_t one = int64_t{1} << kElementFractionBits;
  int64_t shifted = steps + one / 2;
  *whole = int32_t(shifted >= 0 ? shifted / one : -((-shifted + one - 1) / one));
  *fraction = int8_t(steps - int64_t(*whole) * one);
}

void place_element(Config& config, int element, double x, double z) {
  config.probe_x[element] = x;
  config.probe_z[element] = z;
  program_coordinate(x, &config.element_x[element], &config.element_x_frac[element]);
  program_coordinate(z, &config.element_z[element], &config.element_z_frac[element]);
}

Point programmed_position(const Config& config, int element) {
  double one = double(1 << kElementFractionBits);
  return {config.element_x[element] + config.element_x_frac[element] / one,
          config.element_z[element] + config.element_z_frac[element] / one};
}

Point element_position(const Config& config, int element) {
  if (!std::isnan(config.probe_x[element]) && !std::isnan(config.probe_z[element]))
    return {config.probe_x[element], config.probe_z[element]};
  return programmed_position(config, element);
}

static Point arc_point(const Config& config, double arc_degrees) {
  double radius = config.curve_radius;
  double phi = degrees_to_radians(arc_degrees);
  return {radius * std::sin(phi), radius * std::cos(phi) - radius};
}

Point firing_origin(const Config& config, const FiringEntry& firing) {
  if (config.array_type == kCurved) return arc_point(config, firing.origin / 8.0);
  return {firing.origin * 256.0, 0.0};
}

BeamGeometry beam_geometry(const Config& config, const Line& line, unsigned beam) {
  // Take the spacing as signed, because the offset of the left beams is negative
  int offset = 2 * int(beam) - (int(line.scan.beams) - 1);
  double spacing = double(offset) * double(line.scan.mla_spacing);
  double steer = line.firing.angle / 4.0;
  BeamGeometry geometry{};
  double theta = 0.0;
  if (config.array_type == kLinear) {
    geometry.origin = {line.firing.origin * 256.0 + spacing * 8.0, 0.0};
    theta = steer;
  } else if (config.array_type == kPhased) {
    geometry.origin = {line.firing.origin * 256.0, 0.0};
    theta = steer + spacing / 128.0;
  } else {
    double phi = line.firing.origin / 8.0 + spacing / 128.0;
    geometry.origin = arc_point(config, phi);
    theta = phi + steer;
  }
  double radians = degrees_to_radians(theta);
  geometry.direction = {std::sin(radians), std::cos(radians)};
  return geometry;
}

// Output sample n lies two RF samples per sample along the beam
Point beam_point(const BeamGeometry& beam, double sample) {
  double range = 256.0 * sample;
  return {beam.origin.x + range * beam.direction.x, beam.origin.z + range * beam.direction.z};
}

double transmit_time(const Config& config, const Line& line, const Point& point) {
  Point origin = firing_origin(config, line.firing);
  double focus = line.firing.focus * 64.0 * 128.0;
  if (line.firing.mode == kFocused) {
    double theta = degrees_to_radians(line.firing.angle / 4.0);
    if (config.array_type == kCurved) theta += degrees_to_radians(line.firing.origin / 8.0);
    Point direction{std::sin(theta), std::cos(theta)};
    Point source{origin.x + focus * direction.x, origin.z + focus * direction.z};
    double along = (point.x - source.x) * direction.x + (point.z - source.z) * direction.z;
    double to_source = distance(source, point);
    return along < 0 ? focus - to_source : focus + to_source;
  }
  // Plane and diverging directions are measured from the z axis on every array
  double theta = degrees_to_radians(line.scan.tx_angle / 4.0);
  Point direction{std::sin(theta), std::cos(theta)};
  if (line.firing.mode == kPlane)
    return (point.x - origin.x) * direction.x + (point.z - origin.z) * direction.z;
  Point source{origin.x - focus * direction.x, origin.z - focus * direction.z};
  return distance(point, source) - focus;
}

}  // namespace jbf
