#!/usr/bin/env perl
# usage: coverage.pl [--block lsq|l1d] [--build DIR] [--list FILE] [--out DIR]
# Merges the coverage files of the Verilator runs of a block's test list, prints line and
# branch figures of the block's units of rtl/, applies the exclusions, checks the targets and the
# hits of every cover point, and exits non-zero when a target, a point or a file is missing.
use strict;
use warnings;
use File::Basename qw(basename dirname);
use File::Path qw(make_path);
use Getopt::Long;

my $here = dirname(__FILE__);
my $root = dirname(dirname($here));
$root = "." if $root eq "";
my $build = "$root/build/test";
my $block = "lsq";
my ($list, $out);
my $checkers = "$root/dv/checkers";
GetOptions("block=s" => \$block, "build=s" => \$build, "list=s" => \$list, "out=s" => \$out)
  or die "coverage.pl: bad arguments\n";

# blocks: unit, testbench top and folder, RTL list, test list, cover points, exclusions, output
my %blocks = (
  lsq => { dut => "chl_lsq", top => "tb", bench => "dv/tb", rtl => "rtl/chl_lsq.f",
    list => "dv/tests/tests.txt", points => "cover_points.txt", exclusions => "exclusions.txt",
    out => "build/coverage" },
  l1d => { dut => "chl_l1d", top => "tb_cache", bench => "dv/cache", rtl => "rtl/chl_l1d.f",
    list => "dv/cache/tests.txt", points => "cover_points_l1d.txt", exclusions => "exclusions_l1d.txt",
    out => "build/coverage_l1d" },
);
die "coverage.pl: unknown block $block\n" unless $blocks{$block};
my %this = %{ $blocks{$block} };
$list //= "$root/$this{list}";
$out //= "$root/$this{out}";
my $points_file = "$here/$this{points}";
my $exclusions = "$here/$this{exclusions}";

print "coverage of $this{dut} over the runs of ", $list =~ s{^\Q$root\E/}{}r, "\n";

my $line_target = 90.0;
my $branch_target = 90.0;
my @errors;

sub error { push @errors, $_[0]; print "error: $_[0]\n"; }

# runs of the list, named as the runner names their folders
my @runs;
my %known;
open(my $lh, "<", $list) or die "coverage.pl: cannot read $list\n";
while (my $line = <$lh>) {
  $line =~ s/\r?\n$//;
  next if $line =~ /^\s*(#|$)/;
  my ($name, $seed, $flags, $extra) = split ' ', $line;
  if (!defined $seed || defined $extra || $name !~ /^\w+$/ || $seed !~ /^\d+$/) {
    error("$list: cannot parse: $line");
    next;
  }
  my $run = "${name}_$seed";
  if (defined $flags) {
    (my $suffix = $flags) =~ s/,/_/g;
    $run .= "_$suffix";
  }
  push @runs, $run;
  $known{$run} = 1 if defined $flags && ",$flags," =~ /,known,/;
}
close($lh);
error("$list: no test") unless @runs;

# the newest source a coverage file must postdate
my $newest = 0;
for my $source (glob("$root/rtl/*.v"), glob("$root/rtl/include/*.vh"), $list) {
  my $time = (stat($source))[9] // 0;
  $newest = $time if $time > $newest;
}

# every run must have written its own coverage file
my @dat_files;
my @missing;
for my $run (@runs) {
  my $file = "$build/verilator/$this{top}/$run/coverage.dat";
  if (-s $file) {
    open(my $fh, "<", $file) or die "coverage.pl: cannot read $file\n";
    my $head = <$fh> // "";
    close($fh);
    if ($head =~ /^# SystemC::Coverage-3/) {
      error("the coverage file of $run is older than rtl/ or the list, so make test must run first")
        if (stat($file))[9] < $newest;
      push @dat_files, [$run, $file];
      next;
    }
  }
  push @missing, $run;
}
# a run listed as a known issue may have stopped before Verilator wrote its file
for my $run (@missing) {
  if ($known{$run}) {
    print "not counted: $run, a known issue, wrote no coverage file\n";
  } else {
    error("no coverage file from the run of $run");
  }
}
printf "%d of %d runs wrote coverage\n", scalar(@dat_files), scalar(@runs);

make_path($out);
my $merged = "$out/merged.dat";
my $normalized = "$out/normalized.dat";
my $info = "$out/merged.info";
unlink $merged, $normalized, $info;

# The points of one source location are kept apart by instance and by parameter set, which
# would count a branch once for each build and parameterization. Summing them over the hierarchy
# makes a point covered when any build or instance reaches it.
sub normalize {
  my ($from, $to) = @_;
  my (%hits, @order);
  open(my $in, "<", $from) or do { error("cannot read $from"); return };
  my $head = <$in> // "";
  error("$from is not a coverage file") unless $head =~ /^# SystemC::Coverage-3/;
  while (my $line = <$in>) {
    $line =~ s/\r?\n$//;
    if ($line =~ /^C '(.*)' (\d+)$/) {
      my ($fields, $count) = ($1, $2);
      my @pairs = map { [split /\002/, $_, 2] } grep { length } split /\001/, $fields;
      my %field = map { $_->[0] => $_->[1] } @pairs;
      my $type = $field{t} // "";
      my $key = join "", map { "\001$_->[0]\002" . ($_->[0] eq "page" ? "v_$type" : $_->[1]) }
        grep { $_->[0] ne "h" } @pairs;
      push @order, $key unless exists $hits{$key};
      $hits{$key} += $count;
    } else {
      error("$from: cannot parse: $line");
    }
  }
  close($in);
  open(my $outh, ">", $to) or die "coverage.pl: cannot write $to\n";
  print $outh "# SystemC::Coverage-3\n";
  print $outh "C '$_' $hits{$_}\n" for @order;
  close($outh);
}
if (@dat_files) {
  system("verilator_coverage", "--write", $merged, map { $_->[1] } @dat_files) == 0
    or error("verilator_coverage could not merge the coverage files");
  normalize($merged, $normalized);
  system("verilator_coverage", "--write-info", $info, $normalized) == 0
    or error("verilator_coverage could not write $info");
}

# exclusions: file line kind "text on the line" reason
my @excluded;
open(my $eh, "<", $exclusions) or die "coverage.pl: cannot read $exclusions\n";
while (my $line = <$eh>) {
  $line =~ s/\r?\n$//;
  next if $line =~ /^\s*(#|$)/;
  if ($line =~ /^(rtl\/\S+\.v)\s+(\d+)\s+(\w+)\s+"([^"]+)"\s+(\S.*)$/) {
    push @excluded, { file => $1, line => $2, kind => $3, text => $4, reason => $5, used => 0 };
  } else {
    error("$exclusions: cannot parse: $line");
  }
}
close($eh);
for my $rule (@excluded) {
  my $path = "$root/$rule->{file}";
  open(my $fh, "<", $path) or do { error("exclusion names $rule->{file}, which does not exist"); next };
  my @text = <$fh>;
  close($fh);
  my $source = $text[$rule->{line} - 1] // "";
  error("exclusion $rule->{file}:$rule->{line} expects \"$rule->{text}\" on the line")
    if index($source, $rule->{text}) < 0;
}

sub excluded {
  my ($unit, $line, $kind) = @_;
  for my $rule (@excluded) {
    next unless $rule->{file} eq "rtl/$unit" && $rule->{line} == $line;
    next unless $rule->{kind} eq $kind || ($rule->{kind} eq "branch" && $kind ne "line");
    return $rule;
  }
  return undef;
}

# units of each block from its RTL list
# Every file of rtl/ must belong to a block, and the RAM wrapper belongs to both.
my %owner;
for my $name (sort keys %blocks) {
  my $path = "$root/$blocks{$name}{rtl}";
  open(my $fh, "<", $path) or die "coverage.pl: cannot read $path\n";
  while (my $line = <$fh>) {
    $line =~ s/\r?\n$//;
    next if $line =~ m{^\s*(//.*)?$} || $line =~ /^\s*\+(incdir|define)\+\S+\s*$/;
    if ($line =~ /^\s*(chl_\w+\.v)\s*$/) {
      $owner{$1}{$name} = 1;
    } else {
      error("$blocks{$name}{rtl}: cannot parse: $line");
    }
  }
  close($fh);
}
for my $path (glob("$root/rtl/*.v")) {
  my $unit = basename($path);
  error("rtl/$unit is in the RTL list of no block") unless $owner{$unit};
}
my @own_units = sort grep { $owner{$_}{$block} } keys %owner;
error("$this{rtl} names no unit") unless @own_units;

# lcov records of rtl/, one unit a file
my %units;
my @uncovered;
if (-s $info) {
  open(my $ih, "<", $info) or die "coverage.pl: cannot read $info\n";
  my $unit;
  while (my $line = <$ih>) {
    $line =~ s/\r?\n$//;
    if ($line =~ /^SF:(.*)$/) {
      my $path = $1;
      $unit = undef;
      if ($path =~ m{(?:^|/)rtl/((?:include/)?chl_\w+\.(?:v|vh))$}) {
        $unit = $1;
        $units{$unit} //= { lines => {}, branches => [] };
        error("the report names rtl/$unit, which is not in $this{rtl}")
          if $unit =~ /\.v$/ && !$owner{$unit}{$block};
      }
    } elsif ($line =~ /^DA:(\d+),(\d+)/) {
      next unless defined $unit;
      my $hits = $units{$unit}{lines};
      $hits->{$1} = ($hits->{$1} // 0) + $2;
    } elsif ($line =~ /^BRDA:(\d+),(\d+),([^,]+),(\d+|-)$/) {
      next unless defined $unit;
      next if $3 eq "block";
      push @{ $units{$unit}{branches} }, [$1, $3, $4 eq "-" ? 0 : $4];
    } elsif ($line =~ /^(TN:.*|BRF:\d+|BRH:\d+|LF:\d+|LH:\d+|end_of_record)$/) {
    } else {
      error("$info: cannot parse: $line");
    }
  }
  close($ih);
} else {
  error("no merged coverage report");
}

# every unit of the block must be reported
# Verilator puts points only on procedural code and conditional operators, so a unit of wires and
# instances alone has none. Such a unit is listed without figures, and any other one missing fails.
my @wiring_only;
for my $unit (@own_units) {
  my $path = "$root/rtl/$unit";
  next if exists $units{$unit};
  open(my $fh, "<", $path) or do { error("$this{rtl} names rtl/$unit, which does not exist"); next };
  my $text = do { local $/; <$fh> };
  close($fh);
  $text =~ s{//[^\n]*}{}g;
  $text =~ s{/\*.*?\*/}{}gs;
  if ($text =~ /\b(always|initial|function|task)\b|\?/) {
    error("the merged report does not name rtl/$unit");
  } else {
    push @wiring_only, $unit;
  }
}

my %total = (lines => 0, lines_hit => 0, branches => 0, branches_hit => 0, lines_excl => 0,
  branches_excl => 0);
my @rows;
for my $unit (sort keys %units) {
  my %figure = (lines => 0, lines_hit => 0, branches => 0, branches_hit => 0, lines_excl => 0,
    branches_excl => 0);
  my $lines = $units{$unit}{lines};
  for my $number (sort { $a <=> $b } keys %$lines) {
    my $rule = excluded($unit, $number, "line");
    if ($rule) {
      $rule->{used}++;
      $figure{lines_excl}++;
      error("excluded line rtl/$unit:$number was reached") if $lines->{$number} > 0;
      next;
    }
    $figure{lines}++;
    if ($lines->{$number} > 0) {
      $figure{lines_hit}++;
    } else {
      push @uncovered, "rtl/$unit:$number line";
    }
  }
  for my $branch (@{ $units{$unit}{branches} }) {
    my ($number, $kind, $hits) = @$branch;
    my $rule = excluded($unit, $number, $kind);
    if ($rule) {
      $rule->{used}++;
      $figure{branches_excl}++;
      error("excluded branch rtl/$unit:$number $kind was reached") if $hits > 0;
      next;
    }
    $figure{branches}++;
    if ($hits > 0) {
      $figure{branches_hit}++;
    } else {
      push @uncovered, "rtl/$unit:$number $kind";
    }
  }
  $total{$_} += $figure{$_} for keys %figure;
  push @rows, [$unit, \%figure];
}
for my $rule (@excluded) {
  error("exclusion $rule->{file}:$rule->{line} $rule->{kind} matches no coverage point")
    unless $rule->{used};
}

sub percent { my ($hit, $all) = @_; return $all ? 100.0 * $hit / $all : 0.0; }

# a unit without points of a kind shows a dash, not a figure
sub cell {
  my ($hit, $all) = @_;
  return sprintf "%6d/%-6d %6s ", $hit, $all, $all ? sprintf("%.1f%%", percent($hit, $all)) : "-";
}

sub row {
  my ($name, $figure) = @_;
  return sprintf "%-20s %s %s %4d %4d\n", $name, cell($figure->{lines_hit}, $figure->{lines}),
    cell($figure->{branches_hit}, $figure->{branches}), $figure->{lines_excl}, $figure->{branches_excl};
}

my $report = sprintf "%-20s %21s  %21s  %9s\n", "unit", "lines", "branches", "excluded";
$report .= row($_->[0], $_->[1]) for @rows;
$report .= sprintf "%-20s %21s  %21s\n", $_, "no points", "no points" for @wiring_only;
$report .= row("$this{dut} total", \%total);
print "\n$report";

open(my $uh, ">", "$out/uncovered.txt") or die "coverage.pl: cannot write $out/uncovered.txt\n";
print $uh "$_\n" for @uncovered;
close($uh);
printf "%d uncovered lines and branches are listed in %s\n", scalar(@uncovered), "$out/uncovered.txt";

my $line_figure = percent($total{lines_hit}, $total{lines});
my $branch_figure = percent($total{branches_hit}, $total{branches});
error(sprintf "line coverage %.1f%% is below the target of %.0f%%", $line_figure, $line_target)
  if $line_figure < $line_target;
error(sprintf "branch coverage %.1f%% is below the target of %.0f%%", $branch_figure, $branch_target)
  if $branch_figure < $branch_target;

# cover points: name, checker file, and the label or a unique piece of an unlabelled property
my @points;
my %named;
open(my $ph, "<", $points_file) or die "coverage.pl: cannot read $points_file\n";
while (my $line = <$ph>) {
  $line =~ s/\r?\n$//;
  next if $line =~ /^\s*(#|$)/;
  if ($line =~ /^(\w+)\s+\S+\.sv\s/ && $named{$1}++) {
    error("$points_file: cover point $1 is listed twice");
  }
  if ($line =~ /^(\w+)\s+(\S+\.sv)\s+label(?:\s+(\w+))?$/) {
    push @points, { name => $1, file => $2, label => $3 // $1 };
  } elsif ($line =~ /^(\w+)\s+(\S+\.sv)\s+"([^"]+)"$/) {
    push @points, { name => $1, file => $2, text => $3 };
  } else {
    error("$points_file: cannot parse: $line");
  }
}
close($ph);
error("$points_file: no cover point") unless @points;
my %source_lines;
for my $point (grep { exists $_->{text} } @points) {
  my $path = "$checkers/$point->{file}";
  $path = "$root/$this{bench}/$point->{file}" unless -f $path;
  $source_lines{$path} //= do {
    open(my $fh, "<", $path) or die "coverage.pl: cannot read $path\n";
    [<$fh>];
  };
  my @found = grep {
    $source_lines{$path}[$_] =~ /cover property/ && index($source_lines{$path}[$_], $point->{text}) >= 0
  } 0 .. $#{ $source_lines{$path} };
  if (@found == 1) {
    $point->{line} = $found[0] + 1;
  } else {
    error(sprintf "cover point %s: %d cover properties of %s hold \"%s\"", $point->{name},
      scalar(@found), $point->{file}, $point->{text});
  }
}

# user points of one coverage file, summed over the instances
sub user_points {
  my ($file) = @_;
  my %hits;
  open(my $fh, "<", $file) or die "coverage.pl: cannot read $file\n";
  while (my $line = <$fh>) {
    next unless index($line, "v_user") >= 0;
    if ($line =~ /^C '(.*)' (\d+)$/) {
      my %field = map { split /\002/, $_, 2 } grep { length } split /\001/, $1;
      my $key = basename($field{f} // "") . ":" . ($field{o} // "") . ":" . ($field{l} // "");
      $hits{$key} += $2;
    } else {
      error("$file: cannot parse: $line");
    }
  }
  close($fh);
  return \%hits;
}

sub point_hits {
  my ($point, $hits) = @_;
  my ($sum, $seen) = (0, 0);
  for my $key (keys %$hits) {
    my ($file, $label, $line) = split /:/, $key;
    next unless $file eq $point->{file};
    if (exists $point->{label}) {
      next unless $label eq $point->{label};
    } else {
      next unless defined $point->{line} && $label eq "cover" && $line == $point->{line};
    }
    $sum += $hits->{$key};
    $seen = 1;
  }
  return ($sum, $seen);
}

my $merged_points = -s $merged ? user_points($merged) : {};
my %tests_of;
for my $entry (@dat_files) {
  my $hits = user_points($entry->[1]);
  for my $point (@points) {
    my ($sum) = point_hits($point, $hits);
    push @{ $tests_of{ $point->{name} } }, $entry->[0] if $sum > 0;
  }
}
my $point_report = sprintf "%-34s %10s %6s  %s\n", "cover point", "hits", "runs", "first runs";
my @not_hit;
for my $point (@points) {
  my ($sum, $seen) = point_hits($point, $merged_points);
  if (!$seen) {
    error("cover point $point->{name} is not in the merged coverage");
    push @not_hit, $point->{name};
  } elsif ($sum == 0) {
    error("cover point $point->{name} was not hit");
    push @not_hit, $point->{name};
  }
  my @tests = @{ $tests_of{ $point->{name} } // [] };
  my $shown = join(" ", @tests[0 .. ($#tests < 3 ? $#tests : 3)]);
  $point_report .= sprintf "%-34s %10d %6d  %s\n", $point->{name}, $sum, scalar(@tests), $shown;
}
print "\n$point_report";
open(my $th, ">", "$out/cover_points.txt") or die "coverage.pl: cannot write $out/cover_points.txt\n";
print $th $point_report;
for my $point (@points) {
  print $th "$point->{name}: ", join(" ", @{ $tests_of{ $point->{name} } // [] }), "\n";
}
close($th);

printf "\nlines %.1f%%, branches %.1f%% (targets %.0f%% and %.0f%%), %d of %d cover points hit\n",
  $line_figure, $branch_figure, $line_target, $branch_target, @points - @not_hit, scalar(@points);
if (@errors) {
  printf "coverage of %s FAILED: %d errors\n", $this{dut}, scalar(@errors);
  exit 1;
}
print "coverage of $this{dut} passed\n";
