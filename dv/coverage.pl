#!/usr/bin/env perl
# usage: dv/coverage.pl DATA WAIVERS LIMIT 'COVER POINTS' LOG...
use strict;
use warnings;

my ($data, $table, $limit, $names, @logs) = @ARGV;
my (%waiver, %waived, %source, %count, %lines, %all, %hit, %cover);
my $failed = 0;

# waivers: file, source line with leading blanks trimmed, reason
open my $in, '<', $table or die "$table: $!\n";
while (<$in>) {
  chomp;
  next if $. == 1 || /^\s*$/;
  my ($file, $text, $reason) = split /\t/;
  die "$table line $.: a waiver needs a file, a line and a reason\n" unless $reason;
  $waiver{"$file\t$text"} = $reason;
}

sub line_text {
  my ($file, $line) = @_;
  $source{$file} //= do { open my $src, '<', $file or die "$file: $!\n"; [<$src>] };
  my $text = $source{$file}[$line - 1] // '';
  chomp $text;
  $text =~ s/^\s+//;
  return $text;
}

sub has_line {
  my ($file, $text) = @_;
  return 0 unless -f $file;
  line_text($file, 1);
  return grep { line_text($file, $_) eq $text } 1 .. @{ $source{$file} };
}

# one point per file, line, column and kind, summed over instances
open $in, '<', $data or die "$data: $!\n";
while (<$in>) {
  next unless /^C '(.*)' (\d+)$/;
  my ($key, $hits) = ($1, $2);
  my %field = map { split /\x02/, $_, 2 } grep { length } split /\x01/, $key;
  next unless $field{f} =~ m{^rtl/};
  my $point = join "\t", @field{qw(f l n t o)};
  $count{$point} += $hits;
  $lines{$point} //= [$field{l}, map { /(\d+)-(\d+)/ ? $1 .. $2 : $_ } split /,/, $field{S} // ''];
}

# a point is waived when its own line or a line of its block has the text of a waiver
for my $point (keys %count) {
  my ($file, undef, undef, $type) = split /\t/, $point;
  my ($key) = grep { exists $waiver{$_} } map { "$file\t" . line_text($file, $_) } @{ $lines{$point} };
  if ($key) { $waived{$key}++; next; }
  $all{"$file\t$type"}++;
  $all{"total\t$type"}++;
  next unless $count{$point};
  $hit{"$file\t$type"}++;
  $hit{"total\t$type"}++;
}

sub share {
  my ($file, $type) = @_;
  my $all = $all{"$file\t$type"} // 0;
  my $hit = $hit{"$file\t$type"} // 0;
  return ($hit, $all, $all ? 100 * $hit / $all : 100);
}

printf "%-32s %21s %21s\n", 'file', 'lines', 'branches';
my %files = map { (split /\t/)[0] => 1 } keys %all;
for my $file ((sort grep { $_ ne 'total' } keys %files), 'total') {
  printf "%-32s %5d of %5d %5.1f%% %5d of %5d %5.1f%%\n", $file, share($file, 'line'), share($file, 'branch');
}

# cover points of the test plan, summed over the runs
for my $log (@logs) {
  open my $run, '<', $log or next;
  while (<$run>) { $cover{$1} += $2 if /^COVER (\S+) (\d+)/; }
}
$cover{$_} //= 0 for split ' ', $names;
my @zero = grep { !$cover{$_} } sort keys %cover;

for my $key (sort keys %waiver) {
  my ($file, $text) = split /\t/, $key;
  if ($file eq 'cover') {
    next if exists $cover{$text} && !$cover{$text};
    print "waiver of cover point $text: ", exists $cover{$text} ? "reached, remove it\n" : "no such point\n";
  } elsif (has_line($file, $text)) {
    printf "waived %s '%s' (%d points): %s\n", $file, $text, $waived{$key} // 0, $waiver{$key};
    next;
  } else {
    print "waiver of $file '$text': the line is gone\n";
  }
  $failed = 1;
}

for my $name (@zero) {
  if (exists $waiver{"cover\t$name"}) {
    print "waived cover point $name: ", $waiver{"cover\t$name"}, "\n";
  } else {
    print "cover point $name: never reached\n";
    $failed = 1;
  }
}

for my $type ('line', 'branch') {
  my ($hit, $all, $percent) = share('total', $type);
  next if $all && $percent >= $limit;
  printf "%s coverage %.1f%% of %d points is under %d%%\n", $type, $percent, $all, $limit;
  $failed = 1;
}
printf "coverage: %d of %d cover points reached, %s\n", scalar(keys %cover) - @zero, scalar(keys %cover),
  $failed ? 'FAILED' : 'passed';
exit $failed;
